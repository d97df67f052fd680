// Unit test of the verdict unit's self-test against doc/vox_fmon.rst,
// Self-test: each limit comparator output of vox_fmon_limit_compare forced
// stuck at 0 and at 1 from the testbench (and none), at counts below LOW,
// on LOW, between the limits, on HIGH and above HIGH; the JUDGE verdict, the
// SELFTEST record with both swapped compares and the fail bit, fault and the
// self-test count, all from the specification's rules. Then the periodic
// self-test: a SELFTEST_PERIOD committed with a set runs a self-test every
// SELFTEST_PERIOD judged windows, a commanded SELFTEST counts as the
// periodic one, 0 turns it off.

module tb_fmon_selftest;

  localparam int P_WINDOW = 24;
  localparam int P_LOW = 100;
  localparam int P_HIGH = 200;
  localparam int RT = 16;
  localparam int SPR = 6;
  localparam int CLK_HALF = 20000;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int T_LOW = 1;
  localparam int T_HIGH = 2;
  localparam int T_SELFTEST = 8;
  localparam int T_RESTART = 9;
  localparam int CMD_SETTINGS = 0;
  localparam int CMD_SELFTEST = 2;
  // Stuck cases: none, below at 0, below at 1, above at 0, above at 1.
  localparam int NUM_STUCK = 5;
  localparam int NUM_COUNTS = 5;

  logic clk_ref = 1'b0;
  logic rst_ref = 1'b1;
  logic s_count_valid = 1'b0;
  logic [22:0] s_count_data = '0;
  logic s_cmd_valid = 1'b0;
  logic [73:0] s_cmd_data = '0;
  wire s_count_ready;
  wire s_cmd_ready;
  wire [1:0] window_index;
  wire fault;
  wire in_range;
  wire settings_stale;
  wire [7:0] selftest_count;
  wire m_wr_valid;
  wire [31:0] m_wr_data;

  vox_fmon_verdict #(
      .WINDOW         (P_WINDOW),
      .LOW_LIMIT      (P_LOW),
      .HIGH_LIMIT     (P_HIGH),
      .RESP_TIMEOUT   (RT),
      .SYS_PER_REF    (SPR),
      .SELFTEST_PERIOD(0)
  ) u_dut (
      .clk_ref       (clk_ref),
      .rst_ref       (rst_ref),
      .s_count_valid (s_count_valid),
      .s_count_ready (s_count_ready),
      .s_count_data  (s_count_data),
      .s_cmd_valid   (s_cmd_valid),
      .s_cmd_ready   (s_cmd_ready),
      .s_cmd_data    (s_cmd_data),
      .wr_full       (1'b0),
      .window_index  (window_index),
      .fault         (fault),
      .in_range      (in_range),
      .settings_stale(settings_stale),
      .selftest_count(selftest_count),
      .m_wr_valid    (m_wr_valid),
      .m_wr_data     (m_wr_data)
  );

  always #(CLK_HALF) clk_ref = ~clk_ref;

  int errors = 0;
  int seed = 1;
  int cycles = 0;
  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) $display("FAIL t=%0t %s", $time, msg);
  endtask
  always @(posedge clk_ref) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  // Records written into the FIFO (never full here).
  logic [31:0] rec_q[$];
  always @(posedge clk_ref) if (m_wr_valid && !rst_ref) rec_q.push_back(m_wr_data);

  // Count feeder: after each index step, one complete count word with the
  // new index and the count chosen by the test.
  int feed_count = 150;
  logic [1:0] index_prev = 2'b00;
  always @(posedge clk_ref) begin
    logic [1:0] index_now;
    index_now = window_index;
    #1;
    s_count_valid <= 1'b0;
    if (!rst_ref && index_now != index_prev) begin
      s_count_valid <= 1'b1;
      s_count_data  <= {1'b1, index_now, 20'(feed_count)};
    end
    index_prev <= index_now;
  end

  task automatic send_cmd(input int code, input int period);
    @(posedge clk_ref);
    #1;
    s_cmd_valid = 1'b1;
    s_cmd_data  = {16'(period), 2'(code), 16'(P_WINDOW), 20'(P_HIGH), 20'(P_LOW)};
    do @(posedge clk_ref); while (!s_cmd_ready);
    #1;
    s_cmd_valid = 1'b0;
  endtask

  task automatic wait_boundaries(input int n);
    repeat (n) begin
      logic [1:0] i;
      i = window_index;
      while (window_index == i) @(posedge clk_ref);
    end
  endtask

  task automatic pulse_rst_ref();
    @(posedge clk_ref);
    #1;
    rst_ref = 1'b1;
    repeat (4) @(posedge clk_ref);
    #1;
    rst_ref = 1'b0;
  endtask

  function automatic logic [7:0] gray(input int n);
    return 8'(n) ^ (8'(n) >> 1);
  endfunction

  // Outputs of the comparator pair, stuck or true.
  function automatic bit cmp(input int stuck_kind, input bit is_below, input bit truth);
    if (is_below && stuck_kind == 1) return 1'b0;
    if (is_below && stuck_kind == 2) return 1'b1;
    if (!is_below && stuck_kind == 3) return 1'b0;
    if (!is_below && stuck_kind == 4) return 1'b1;
    return truth;
  endfunction

  task automatic force_stuck(input int stuck_kind);
    case (stuck_kind)
      1: force u_dut.u_limit_compare.below = 1'b0;
      2: force u_dut.u_limit_compare.below = 1'b1;
      3: force u_dut.u_limit_compare.above = 1'b0;
      4: force u_dut.u_limit_compare.above = 1'b1;
      default: ;
    endcase
  endtask

  task automatic release_stuck();
    release u_dut.u_limit_compare.below;
    release u_dut.u_limit_compare.above;
  endtask

  int n_cases = 0;
  int n_fail_expected = 0;
  int n_fail_seen = 0;
  int n_between_stuck_not = 0;

  task automatic stuck_case(input int stuck_kind, input int count);
    bit below_j, above_j, below_s, above_s, exp_b, exp_a, fail_bit;
    logic [31:0] r;
    int want_verdict;
    // The model, from the specification: JUDGE with the judged limits,
    // SELFTEST with them swapped against the expected values.
    below_j = cmp(stuck_kind, 1'b1, count < P_LOW);
    above_j = cmp(stuck_kind, 1'b0, count > P_HIGH);
    below_s = cmp(stuck_kind, 1'b1, count < P_HIGH);
    above_s = cmp(stuck_kind, 1'b0, count > P_LOW);
    exp_b = !(count == P_HIGH || above_j);
    exp_a = !(count == P_LOW || below_j);
    fail_bit = (below_s != exp_b) || (above_s != exp_a);
    want_verdict = below_j ? T_LOW : (above_j ? T_HIGH : 0);
    n_cases++;
    if (fail_bit) n_fail_expected++;
    feed_count = count;
    pulse_rst_ref();
    force_stuck(stuck_kind);
    // Window 1 is answered but partial; SELFTEST arms it; window 2 is
    // judged and runs it.
    wait_boundaries(1);
    repeat (RT + 4) @(posedge clk_ref);
    send_cmd(CMD_SELFTEST, 0);
    rec_q.delete();
    wait_boundaries(1);
    repeat (RT + 6) @(posedge clk_ref);
    release_stuck();
    if (want_verdict != 0) begin
      if (rec_q.size() == 0)
        fail($sformatf("stuck %0d count %0d: no verdict record", stuck_kind, count));
      else begin
        r = rec_q.pop_front();
        if (r !== {4'(want_verdict), 1'b0, 7'h0, 20'(count)})
          fail($sformatf(
               "stuck %0d count %0d: verdict record %08h, model type %0d",
               stuck_kind,
               count,
               r,
               want_verdict
               ));
      end
    end
    if (rec_q.size() != 1) begin
      fail($sformatf(
           "stuck %0d count %0d: %0d records after the verdict, model 1 SELFTEST",
           stuck_kind,
           count,
           rec_q.size()
           ));
      return;
    end
    r = rec_q.pop_front();
    if (r !== {4'(T_SELFTEST), 1'b0, 4'h0, above_s, below_s, fail_bit, 20'(count)})
      fail($sformatf(
           "stuck %0d count %0d: SELFTEST record %08h, model below' %0b above' %0b fail %0b",
           stuck_kind,
           count,
           r,
           below_s,
           above_s,
           fail_bit
           ));
    if (r[20]) n_fail_seen++;
    // fault is 1 from rst_ref (no CLEAR here); in-range only after a
    // verdict-free judgement and a passing self-test.
    if (fault !== 1'b1) fail("fault low without a CLEAR");
    if (in_range !== !(below_j || above_j || fail_bit))
      fail($sformatf("stuck %0d count %0d: in-range %b", stuck_kind, count, in_range));
    if (selftest_count !== gray(1))
      fail($sformatf("self-test count %h after one self-test", selftest_count));
    // The specification's claims: a comparator stuck at "not below" or
    // "not above" fails the self-test of a count strictly between the
    // limits.
    if ((stuck_kind == 1 || stuck_kind == 3) && count > P_LOW && count < P_HIGH) begin
      n_between_stuck_not++;
      if (!r[20]) fail($sformatf("stuck %0d between the limits: self-test passed", stuck_kind));
    end
    if (stuck_kind == 0 && r[20]) fail($sformatf("healthy comparators failed at %0d", count));
  endtask

  // Periodic: self-tests every period judged windows, over n windows.
  int n_periodic = 0;
  task automatic periodic_case(input int period, input int n_windows, input int commanded_at);
    int since = 0;
    int st_expected = 0;
    int st_seen = 0;
    feed_count = 150;
    pulse_rst_ref();
    // Window 1 partial; the set with the period applies at boundary 1 and
    // counts from window 1's JUDGE on, which never comes (not judged).
    repeat (2) @(posedge clk_ref);
    send_cmd(CMD_SETTINGS, period);
    repeat (RT + 4) @(posedge clk_ref);
    rec_q.delete();
    for (int w = 2; w < 2 + n_windows; w++) begin
      bit armed;
      armed = 1'b0;
      if (w == commanded_at) begin
        send_cmd(CMD_SELFTEST, 0);
        armed = 1'b1;
      end
      wait_boundaries(1);
      repeat (RT + 4) @(posedge clk_ref);
      // The model: due when period != 0 and the count of judged windows
      // without a self-test reached period - 1.
      if (armed || (period != 0 && since >= period - 1)) begin
        st_expected++;
        since = 0;
      end else if (period != 0) since++;
      while (rec_q.size() > 0) begin
        logic [31:0] r;
        r = rec_q.pop_front();
        if (r[31:28] == 4'(T_SELFTEST)) begin
          st_seen++;
          if (r !== {4'(T_SELFTEST), 1'b0, 7'b110, 20'(150)})
            fail($sformatf("periodic SELFTEST record %08h", r));
        end else fail($sformatf("period %0d: unexpected record %08h", period, r));
      end
      if (st_seen != st_expected)
        fail($sformatf(
             "period %0d window %0d: %0d self-tests, model %0d", period, w, st_seen, st_expected));
      if (selftest_count !== gray(st_seen)) fail("self-test count not the number run");
    end
    n_periodic += st_seen;
  endtask

  initial begin
    int counts[NUM_COUNTS];
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk_ref);
    #1;
    rst_ref = 1'b0;
    counts = '{
        P_LOW - 1 - int'($urandom_range(0, 50)),
        P_LOW,
        P_LOW + 1 + int'($urandom_range(0, P_HIGH - P_LOW - 2)),
        P_HIGH,
        P_HIGH + 1 + int'($urandom_range(0, 50))
    };
    for (int s = 0; s < NUM_STUCK; s++)
    for (int c = 0; c < NUM_COUNTS; c++) stuck_case(s, counts[c]);
    periodic_case(3, 12, 6);
    periodic_case(1, 6, 0);
    periodic_case(4, 12, 3);
    periodic_case(0, 8, 4);
    $display("INFO stuck cases=%0d, failing self-tests model/seen=%0d/%0d, periodic self-tests=%0d",
             n_cases, n_fail_expected, n_fail_seen, n_periodic);
    $display(
        "FIGURE comparator stuck at 'not below'/'not above' with a count between the limits: %0d of %0d failed the self-test (target all)",
        n_between_stuck_not, 2);
    if (n_fail_seen != n_fail_expected || n_between_stuck_not != 2)
      fail("failing self-tests not as the model");
    if (errors == 0) $display("PASS tb_fmon_selftest seed=%0d", seed);
    else $display("FAIL tb_fmon_selftest seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
