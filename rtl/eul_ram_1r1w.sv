`include "eul_assert.svh"

module eul_ram_1r1w #(
    parameter  int unsigned Depth = 16,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // arrays of 64 bits or less stay in flops on ASAP7, because a register
  // file macro would cost more area than the flops
`ifdef EUL_ASAP7
  localparam bit UseMacro = (Depth * Width) > 64;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef EUL_ASAP7

    // the liberty views give no polarity, so enables and write mask are taken
    // as active high, and read data is only defined in the cycle after a read

    // tile by depth: fakeregfile_32x46, fakeregfile_64x64, fakeregfile_128x64
    localparam int unsigned TileDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
    localparam int unsigned TileWidth = (Depth <= 32) ? 46 : 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned NumBanks = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned NumTileCols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
    localparam int unsigned PadW = NumTileCols * TileWidth;

    logic [TileAddrW-1:0] waddr_tile;
    logic [TileAddrW-1:0] raddr_tile;
    logic [BankW-1:0] wbank;
    logic [BankW-1:0] rbank;
    logic [BankW-1:0] rbank_q;
    logic [PadW-1:0] wdata_pad;
    logic [PadW-1:0] wmask_pad;
    logic [NumBanks-1:0][PadW-1:0] rdata_bank;

    assign waddr_tile = TileAddrW'(waddr_i);
    assign raddr_tile = TileAddrW'(raddr_i);
    assign wbank = BankW'(waddr_i >> TileAddrW);
    assign rbank = BankW'(raddr_i >> TileAddrW);

    // unused columns of the last tile are written as 0 and masked off
    assign wdata_pad = PadW'(wdata_i);
    assign wmask_pad = PadW'({Width{1'b1}});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rbank_q <= '0;
      end else if (re_i) begin
        rbank_q <= rbank;
      end
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic wen;
      logic ren;

      assign wen = we_i && (wbank == BankW'(b));
      assign ren = re_i && (rbank == BankW'(b));

      for (genvar c = 0; c < NumTileCols; c++) begin : g_col
        if (TileDepth == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (raddr_tile),
              .wen_in   (wen),
              .waddr_in (waddr_tile),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in (wmask_pad[c*TileWidth+:TileWidth]),
              .rdata_out(rdata_bank[b][c*TileWidth+:TileWidth])
          );
        end else if (TileDepth == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (raddr_tile),
              .wen_in   (wen),
              .waddr_in (waddr_tile),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in (wmask_pad[c*TileWidth+:TileWidth]),
              .rdata_out(rdata_bank[b][c*TileWidth+:TileWidth])
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (raddr_tile),
              .wen_in   (wen),
              .waddr_in (waddr_tile),
              .wdata_in (wdata_pad[c*TileWidth+:TileWidth]),
              .wmask_in (wmask_pad[c*TileWidth+:TileWidth]),
              .rdata_out(rdata_bank[b][c*TileWidth+:TileWidth])
          );
        end
      end
    end

    assign rdata_o = rdata_bank[rbank_q][Width-1:0];
`endif
  end else begin : g_model

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

`ifdef SYNTHESIS
    assign rdata_o = rdata_q;
`else
    // read data is defined only in the cycle after a read, as on the macros,
    // so simulation shows garbage to a user that counts on it being held
    logic read_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= re_i;
      end
    end

    assign rdata_o = read_q ? rdata_q : ~rdata_q;
`endif

  end

  `EUL_ASSERT(WaddrInRange, we_i |-> (32'(waddr_i) < Depth))
  `EUL_ASSERT(RaddrInRange, re_i |-> (32'(raddr_i) < Depth))

endmodule
