module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    output wire [45:0] rdata_out
);

  reg [45:0] mem     [0:31];
  reg [45:0] rdata_q;
  reg        read_q;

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
  assign rdata_out = read_q ? rdata_q : {46{1'bx}};

endmodule
