`include "eul_assert.svh"

module eul_ram_1rw #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // arrays of 64 bits or less stay in flops on ASAP7, because a macro would
  // cost more area than the flops
`ifdef EUL_ASAP7
  localparam bit UseMacro = (Depth * Width) > 64;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef EUL_ASAP7

    // the liberty views give no polarity, so enables and write mask are taken
    // as active high, and read data is only defined in the cycle after a read

    // tile by width: fakeram7_256x32, fakeram7_128x64, fakeram7_64x256
    localparam int unsigned TileWidth = (Width <= 32) ? 32 : (Width <= 64) ? 64 : 256;
    localparam int unsigned TileDepth = (Width <= 32) ? 256 : (Width <= 64) ? 128 : 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned NumBanks = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned NumTileCols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
    localparam int unsigned PadW = NumTileCols * TileWidth;

    logic [TileAddrW-1:0] addr_tile;
    logic [BankW-1:0] bank;
    logic [BankW-1:0] rbank_q;
    logic [PadW-1:0] wdata_pad;
    logic [NumBanks-1:0][PadW-1:0] rdata_bank;

    assign addr_tile = TileAddrW'(addr_i);
    assign bank = BankW'(addr_i >> TileAddrW);

    // unused columns of the last tile are written as 0 and never read
    assign wdata_pad = PadW'(wdata_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rbank_q <= '0;
      end else if (ce_i && !we_i) begin
        rbank_q <= bank;
      end
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic ce;

      assign ce = ce_i && (bank == BankW'(b));

      for (genvar c = 0; c < NumTileCols; c++) begin : g_col
        if (TileWidth == 32) begin : g_ram32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(addr_tile),
              .wd_in  (wdata_pad[c*TileWidth+:TileWidth]),
              .rd_out (rdata_bank[b][c*TileWidth+:TileWidth])
          );
        end else if (TileWidth == 64) begin : g_ram64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(addr_tile),
              .wd_in  (wdata_pad[c*TileWidth+:TileWidth]),
              .rd_out (rdata_bank[b][c*TileWidth+:TileWidth])
          );
        end else begin : g_ram256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(addr_tile),
              .wd_in  (wdata_pad[c*TileWidth+:TileWidth]),
              .rd_out (rdata_bank[b][c*TileWidth+:TileWidth])
          );
        end
      end
    end

    assign rdata_o = rdata_bank[rbank_q][Width-1:0];
`endif
  end else begin : g_model

    logic [Width-1:0] mem_q[Depth];

    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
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
        read_q <= ce_i && !we_i;
      end
    end

    assign rdata_o = read_q ? rdata_q : ~rdata_q;
`endif

  end

  `EUL_ASSERT(AddrInRange, ce_i |-> (32'(addr_i) < Depth))

endmodule
