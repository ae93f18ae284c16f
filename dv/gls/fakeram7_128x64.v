module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  reg [63:0] mem     [0:127];
  reg [63:0] rdata_q;
  reg        read_q;

  always @(posedge clk) begin
    read_q <= ce_in && !we_in;
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rdata_q <= mem[addr_in];
    end
  end

  // read data is defined only in the cycle after a read
  assign rd_out = read_q ? rdata_q : {64{1'bx}};

endmodule
