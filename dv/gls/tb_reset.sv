`timescale 1ns / 1ps

module tb_reset;

  localparam int NumLanes = 76;
  localparam int LaneWordW = 35;
  localparam real ClockNs = 2.5;
  localparam int ResetCycles = 6;
  localparam int RunCycles = 48;
  localparam int CyclesPerXing = 10;
  localparam logic [15:0] IdAddr = 16'h0000;
  localparam logic [31:0] IdValue = 32'h45554C31;

  logic                          clk;
  logic                          rst_n;
  logic                          strobe;
  logic [NumLanes*LaneWordW-1:0] lane_data;
  logic [          NumLanes-1:0] lane_valid;
  logic                          l1a_valid;
  logic                          l1a_accept;
  logic [                  11:0] l1a_xnum;
  logic [                  63:0] l1a_algo;
  logic                          tvalid;
  logic [                  63:0] tdata;
  logic                          tlast;
  logic                          psel;
  logic                          penable;
  logic [                  15:0] paddr;
  logic [                  31:0] prdata;
  logic                          pready;
  logic                          pslverr;

  eul_top u_top (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .strobe_i       (strobe),
      .orbit_i        (1'b0),
      .resync_i       (1'b0),
      .daq_busy_i     (1'b0),
      .lane_data_i    (lane_data),
      .lane_valid_i   (lane_valid),
      .l1a_valid_o    (l1a_valid),
      .l1a_accept_o   (l1a_accept),
      .l1a_xnum_o     (l1a_xnum),
      .l1a_algo_o     (l1a_algo),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (1'b0),
      .paddr_i        (paddr),
      .pprot_i        (3'd0),
      .pwdata_i       (32'd0),
      .pstrb_i        (4'd0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr)
  );

  initial clk = 1'b0;
  always #(ClockNs / 2) clk = ~clk;

  int   errors = 0;
  int   cycle = 0;
  int   unknown_cycles = 0;
  int   data_unknown_cycles = 0;
  logic id_read = 1'b0;
  logic apb_done = 1'b0;

  // Icarus takes a concatenation as unknown in $isunknown even when every bit
  // is known, so x and z are found with a reduction instead
  function automatic logic control_known();
    return (^{pready, pslverr, tvalid, tlast, l1a_valid, l1a_accept}) !== 1'bx;
  endfunction

  task automatic show(string what);
    $display("%s cycle %0d: pready=%b pslverr=%b tvalid=%b tlast=%b l1a_valid=%b l1a_accept=%b",
             what, cycle, pready, pslverr, tvalid, tlast, l1a_valid, l1a_accept);
  endtask

  initial begin
    rst_n = 1'b0;
    strobe = 1'b0;
    lane_data = '0;
    lane_valid = '0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;

    // reset held from time zero, every flop starts at x
    repeat (ResetCycles) begin
      @(negedge clk);
      if (!control_known() || pready !== 1'b0 || tvalid !== 1'b0 || l1a_valid !== 1'b0) begin
        show("ERROR in reset");
        errors++;
      end
    end
    rst_n = 1'b1;

    // the synchronizer ends the internal reset two edges after release
    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if (!control_known()) begin
        show("ERROR unknown control output");
        unknown_cycles++;
        errors++;
      end
      if ((^{l1a_xnum, l1a_algo, tdata, prdata}) === 1'bx) begin
        data_unknown_cycles++;
      end

      // stimulus for the next edge
      strobe = (cycle >= 2) && ((cycle - 2) % CyclesPerXing == 0);
      if (apb_done) begin
        psel = 1'b0;
        penable = 1'b0;
      end else if (psel) begin
        penable = 1'b1;
      end else if (cycle == 1 && !id_read) begin
        // ID read set up in the first cycle after the internal reset ends
        psel  = 1'b1;
        paddr = IdAddr;
      end

      // the read completes at the next edge if pready is high in its access phase
      apb_done = psel && penable && (pready === 1'b1);
      if (apb_done) begin
        if (pslverr !== 1'b0 || prdata !== IdValue) begin
          $display("ERROR ID read: pslverr=%b prdata=%h expected %h", pslverr, prdata, IdValue);
          errors++;
        end
        id_read = 1'b1;
      end
    end

    if (!id_read) begin
      $display("ERROR ID read did not complete");
      errors++;
    end
    $display(
        "gls-reset: %0d cycles after release, %0d with an unknown control output, %0d with unknown data outputs",
        RunCycles, unknown_cycles, data_unknown_cycles);
    if (errors == 0) begin
      $display("PASS gls-reset");
    end else begin
      $display("FAIL gls-reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
