module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  reg [31:0] mem     [0:255];
  reg [31:0] rdata_q;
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
  assign rd_out = read_q ? rdata_q : {32{1'bx}};

endmodule
