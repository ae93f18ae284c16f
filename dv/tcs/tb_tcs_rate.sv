module tb_tcs_rate;
  import eul_pkg::*;

  localparam int NumWords = 2 * NumAlgos;
  localparam int RunCycles = 40000;
  localparam int MaxWait = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic decide;
  logic [NumAlgos-1:0] pre;
  logic [NumAlgos-1:0] pass;
  logic clear;
  logic rd_req;
  logic [$clog2(NumWords)-1:0] rd_word;
  logic rd_ack;
  logic [31:0] rd_data;
  logic ready;

  eul_tcs_rate dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .decide_i (decide),
      .pre_i    (pre),
      .pass_i   (pass),
      .clear_i  (clear),
      .rd_req_i (rd_req),
      .rd_word_i(rd_word),
      .rd_ack_o (rd_ack),
      .rd_data_o(rd_data),
      .ready_o  (ready)
  );

  always #5 clk = ~clk;

  // history since the latest reset: L1A cycle and bits of each crossing, and the
  // cycle in which each clear pulse is taken
  int l1a_cycle[$];
  logic [NumAlgos-1:0] l1a_pre[$];
  logic [NumAlgos-1:0] l1a_pass[$];
  int clear_cycle[$];

  int fails = 0;
  int reads = 0;
  int nonzero_reads = 0;
  int zero_after_clear = 0;
  int clear_before_read = 0;
  int clear_at_setup = 0;
  int reads_after_reset = 0;
  int reads_before_l1a = 0;
  int max_wait = 0;
  int crossings = 0;
  int resets = 0;

  // the count over every crossing whose L1A is before cycle setup and after the
  // latest clear taken by then; a clear taken in cycle x comes from a write
  // completing in x - 1, counts crossings from cycle x + 1 and zeroes reads set
  // up from cycle x
  function automatic longint expected(int word, int setup);
    int latest;
    longint count;
    int a;
    latest = -1;
    foreach (clear_cycle[i]) if (clear_cycle[i] <= setup) latest = clear_cycle[i] + 1;
    count = 0;
    a = word / 2;
    foreach (l1a_cycle[i]) begin
      if (l1a_cycle[i] < setup && l1a_cycle[i] >= latest) begin
        count += (word % 2 == 0) ? longint'(l1a_pre[i][a]) : longint'(l1a_pass[i][a]);
      end
    end
    return count & 64'hFFFF_FFFF;
  endfunction

  // a clear in (latest L1A before the setup, setup] leaves nothing to count
  function automatic bit clear_since_l1a(int setup);
    int last;
    last = -1;
    foreach (l1a_cycle[i]) if (l1a_cycle[i] < setup) last = l1a_cycle[i];
    foreach (clear_cycle[i]) begin
      if (clear_cycle[i] <= setup && clear_cycle[i] + 1 > last && last >= 0) return 1;
    end
    return 0;
  endfunction

  // cycle numbers: a signal driven in the loop iteration for cycle e is sampled at edge e
  int e = 0;
  int next_decide;
  int reset_at;
  int reset_len;
  int released_at;

  // apb emulation: a transfer needs a setup and an access cycle, and the request
  // reaches the counters in the cycle after the setup, as from eul_csr
  typedef enum int {
    BusIdle,
    BusReadReq,
    BusReadWait,
    BusReadDrop,
    BusClear
  } bus_e;
  bus_e bus = BusIdle;
  int bus_free = 0;
  int setup;
  int word;
  longint want;
  bit want_zero_path;

  task automatic drop_history();
    l1a_cycle.delete();
    l1a_pre.delete();
    l1a_pass.delete();
    clear_cycle.delete();
  endtask

  initial begin
    decide = 1'b0;
    pre = '0;
    pass = '0;
    clear = 1'b0;
    rd_req = 1'b0;
    rd_word = '0;
    next_decide = 40 + $urandom_range(0, 80);
    reset_at = 9000 + $urandom_range(0, 3000);
    reset_len = 3;
    released_at = 0;

    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    e = 2;

    while (e < RunCycles) begin
      @(negedge clk);
      e++;

      decide = 1'b0;
      clear  = 1'b0;

      // reset in mid-traffic, with a read set up in the first cycle after it
      if (e == reset_at) begin
        rst_n = 1'b0;
        rd_req = 1'b0;
        bus = BusIdle;
        drop_history();
        resets++;
      end
      if (!rst_n) begin
        if (e < reset_at + reset_len) continue;
        rst_n = 1'b1;
        released_at = e;
        next_decide = e + 12 + $urandom_range(0, 150);
        reset_at = (resets < 3) ? e + 8000 + $urandom_range(0, 3000) : RunCycles + 1;
        bus_free = e;
        bus = BusIdle;
      end

      // response seen by the bus in this cycle
      if (bus == BusReadWait && rd_ack) begin
        int waited;
        waited = e + 1 - setup;
        if (waited > max_wait) max_wait = waited;
        if (waited > MaxWait) begin
          fails++;
          $display("FAIL read of word %0d set up in cycle %0d took %0d cycles", word, setup, waited);
        end
        if (longint'(rd_data) != want) begin
          fails++;
          if (fails < 20)
            $display("FAIL read of word %0d set up in cycle %0d: got %0d, want %0d", word, setup,
                     rd_data, want);
        end
        reads++;
        if (want != 0) nonzero_reads++;
        if (want_zero_path) zero_after_clear++;
        bus = BusReadDrop;
        bus_free = e + 2;
      end else if (bus == BusReadDrop) begin
        rd_req = 1'b0;
        bus = BusIdle;
      end

      // crossings every ten cycles, L1A in the cycle after the decision
      if (e == next_decide) begin
        decide = 1'b1;
        for (int a = 0; a < NumAlgos; a++) begin
          int density;
          density = (crossings % 97 < 5) ? 100 : 30 + (a % 4) * 20;
          pre[a]  = ($urandom_range(0, 99) < density);
          pass[a] = pre[a] && ($urandom_range(0, 3) != 0);
        end
        l1a_cycle.push_back(e + 1);
        l1a_pre.push_back(pre);
        l1a_pass.push_back(pass);
        next_decide = e + CyclesPerXing;
        crossings++;
      end

      // the next transfer can set up in the cycle in which a clear is taken
      if (bus == BusClear && e == setup + 2) begin
        clear = 1'b1;
        clear_cycle.push_back(e);
        if (l1a_cycle.size() > 0) clear_before_read++;
        bus = BusIdle;
        bus_free = e;
      end

      // a transfer starting with its setup cycle in e
      if (bus == BusIdle && e >= bus_free) begin
        int pick;
        pick = $urandom_range(0, 99);
        if (e == released_at || pick < 45) begin
          setup = e;
          word = $urandom_range(0, NumWords - 1);
          want = expected(word, setup);
          want_zero_path = clear_since_l1a(setup);
          if (e == released_at) reads_after_reset++;
          if (clear_cycle.size() > 0 && clear_cycle[$] == e) clear_at_setup++;
          if (l1a_cycle.size() == 0 || l1a_cycle[0] >= setup) reads_before_l1a++;
          bus = BusReadReq;
        end else if (pick < 50) begin
          // write completing in cycle e + 1, pulse taken in e + 2
          bus = BusClear;
          setup = e;
        end else if (pick < 53) begin
          bus_free = e + $urandom_range(1, 25);
        end
      end else if (bus == BusReadReq) begin
        rd_req = 1'b1;
        rd_word = word[$clog2(NumWords)-1:0];
        bus = BusReadWait;
      end
    end

    $display("tcs_rate: %0d crossings, %0d reads (%0d nonzero, %0d zeroed by a clear after the", crossings,
             reads, nonzero_reads, zero_after_clear);
    $display("tcs_rate: latest L1A, %0d before the first L1A, %0d in the first cycle after reset),",
             reads_before_l1a, reads_after_reset);
    $display("tcs_rate: %0d clears (%0d taken in the setup cycle of a read), %0d resets,",
             clear_before_read, clear_at_setup, resets);
    $display("tcs_rate: longest read %0d cycles", max_wait);
    if (reads < 1000 || nonzero_reads < 500 || zero_after_clear < 5 || reads_after_reset < 3 ||
        reads_before_l1a < 3 || resets < 3 || clear_at_setup < 5) begin
      fails++;
      $display("FAIL weak stimulus");
    end
    if (fails != 0) $fatal(1, "tcs_rate: %0d failures", fails);
    $display("TEST tcs_rate PASS");
    $finish;
  end

endmodule
