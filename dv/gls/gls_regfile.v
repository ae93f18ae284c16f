module gls_regfile #(
    parameter integer DEPTH  = 32,
    parameter integer ADDR_W = 5,
    parameter integer WIDTH  = 46
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    output wire [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  reg             read_q;

  // a write lands after a read of the same edge, so the read sees the old word
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    read_q <= ren_in;
    if (ren_in) begin
      rdata_q <= mem[raddr_in];
    end
  end

  // read data is defined only in the cycle after a read
  assign rdata_out = read_q ? rdata_q : {WIDTH{1'bx}};

endmodule
