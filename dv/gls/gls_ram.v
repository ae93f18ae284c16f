module gls_ram #(
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6,
    parameter integer WIDTH  = 64
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output wire [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;
  reg             read_q;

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
  assign rd_out = read_q ? rdata_q : {WIDTH{1'bx}};

endmodule
