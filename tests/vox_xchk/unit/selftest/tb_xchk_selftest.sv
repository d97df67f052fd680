// Unit test of vox_xchk_selftest against the specification's comparator
// self-test and sweep: a cycle model of the shared injector (commanded and
// sweep starts, busy, due, wait, sweep pin), the check of the injected pin
// only, the result and SWEEP slots with their lost flag and the sweep count,
// with random periods, a random record sink and rst_sys in operation, at 16,
// 20 and 256 pins (the full 8-bit pin index).

module xchk_selftest_bench #(
    parameter int N_PINS = 16,
    parameter int RUN_CYCLES = 30000,
    parameter bit LONG_WAIT = 1'b0
) (
    output bit done,
    output int errors
);

  `include "vox_xchk_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int WATCHDOG_CYCLES = 500000;
  localparam int MAX_FAIL_LINES = 30;
  localparam int SEGMENT_CYCLES = 300;
  localparam int WAIT_MAX = 65535;
  // Busy: from the start edge through the four edges after its check edge
  // (the flag is high in the cycles before the next six edges).
  localparam int BUSY_EDGES = 6;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic selftest_start = 1'b0;
  logic [7:0] selftest_pin = '0;
  logic [15:0] sweep_period = '0;
  logic [N_PINS-1:0] diff_o = '0;
  logic [N_PINS-1:0] diff_oe = '0;
  logic m_rec_ready = 1'b0;
  wire [N_PINS-1:0] inject_mask;
  wire [N_PINS-1:0] check_mask;
  wire selftest_fail;
  wire selftest_busy;
  wire [19:0] sweep_count;
  wire m_rec_valid;
  wire [31:0] m_rec_data;

  vox_xchk_selftest #(
      .N_PINS(N_PINS)
  ) u_dut (
      .clk_sys       (clk_sys),
      .rst_sys       (rst_sys),
      .selftest_start(selftest_start),
      .selftest_pin  (selftest_pin),
      .sweep_period  (sweep_period),
      .diff_o        (diff_o),
      .diff_oe       (diff_oe),
      .inject_mask   (inject_mask),
      .check_mask    (check_mask),
      .selftest_fail (selftest_fail),
      .selftest_busy (selftest_busy),
      .sweep_count   (sweep_count),
      .m_rec_valid   (m_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_data    (m_rec_data)
  );

  // Model state after the last edge.
  logic [N_PINS-1:0] m_inject, m_check;
  bit m_inject_sweep, m_check_sweep;
  int m_busy_left;
  int m_wait, m_sweep_pin, m_sweep_count;
  bit m_sweep_failed;
  bit m_res_valid, m_sw_valid, m_lost;
  logic [31:0] m_res, m_sw;
  longint m_res_seq, m_sw_seq, m_seq;
  bit reset_seen = 1'b0;
  int cycles = 0;
  int last_rst_edge = 0;
  int n_pass = 0, n_fail = 0, n_drop = 0, n_lost = 0, n_b2b = 0, n_taken = 0;
  int n_fail_o = 0, n_fail_oe = 0, n_pass_other = 0, n_fail_other = 0;
  int n_sweep_starts = 0, n_sweep_checks = 0, n_sweep_fails = 0, n_sweeps = 0;
  int n_sweep_rec_failed = 0, n_both_at_edge = 0, n_sweep_drop = 0, n_due_busy = 0;
  int n_cmd_starts = 0;
  int last_start_edge = -100;
  // Sweep starts: edge and pin, for the directed schedule checks.
  int sw_edge[$], sw_pin[$];

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL N_PINS=%0d cycle=%0d %s", N_PINS, cycles, msg);
  endtask

  function automatic int mask_pin(input logic [N_PINS-1:0] m);
    for (int p = 0; p < N_PINS; p++) if (m[p]) return p;
    return -1;
  endfunction

  function automatic bit m_due();
    return sweep_period != 0 && m_wait >= int'(sweep_period);
  endfunction

  function automatic bit m_busy();
    return m_busy_left > 0 || m_due();
  endfunction

  // The check of the present edge: pin k's own two flags; the other pins'
  // flags are not judged.
  function automatic bit check_pass();
    int k = mask_pin(m_check);
    return diff_o[k] && diff_oe[k];
  endfunction

  function automatic bit model_fail_now();
    return m_check != '0 && !check_pass();
  endfunction

  // A record enters its slot or is dropped; lost follows the source's flag.
  task automatic push(input logic [31:0] rec, input bit is_sweep);
    if (is_sweep ? !m_sw_valid : !m_res_valid) begin
      rec[27] = m_lost;
      if (m_lost) n_lost++;
      m_lost = 1'b0;
      m_seq++;
      if (is_sweep) begin
        m_sw_valid = 1'b1;
        m_sw = rec;
        m_sw_seq = m_seq;
      end else begin
        m_res_valid = 1'b1;
        m_res = rec;
        m_res_seq = m_seq;
      end
    end else begin
      m_lost = 1'b1;
      n_drop++;
      if (is_sweep) n_sweep_drop++;
    end
  endtask

  function automatic bit offer_sweep();
    return m_sw_valid && (!m_res_valid || m_sw_seq < m_res_seq);
  endfunction

  task automatic model_edge();
    int k;
    bit pass, sw_start, cmd_start;
    logic [19:0] value;
    logic [N_PINS-1:0] others;
    if (rst_sys) begin
      m_inject = '0;
      m_check = '0;
      m_inject_sweep = 1'b0;
      m_check_sweep = 1'b0;
      m_busy_left = 0;
      m_wait = 1;
      m_sweep_pin = 0;
      m_sweep_count = 0;
      m_sweep_failed = 1'b0;
      m_res_valid = 1'b0;
      m_sw_valid = 1'b0;
      m_lost = 1'b0;
      reset_seen = 1'b1;
      last_rst_edge = cycles;
      return;
    end
    // The slot offered is free again at the edge that hands it over.
    if ((m_res_valid || m_sw_valid) && m_rec_ready) begin
      n_taken++;
      if (offer_sweep()) m_sw_valid = 1'b0;
      else m_res_valid = 1'b0;
    end
    if (m_check != '0) begin
      k = mask_pin(m_check);
      pass = check_pass();
      others = (diff_o | diff_oe) & ~m_check;
      value = '0;
      value[SELFTEST_SEEN_O_BIT] = diff_o[k];
      value[SELFTEST_SEEN_OE_BIT] = diff_oe[k];
      value[SELFTEST_SEEN_OTHER_BIT] = others != '0;
      value[SELFTEST_SWEEP_BIT] = m_check_sweep;
      value[RECORD_PIN_MSB:RECORD_PIN_LSB] = 8'(k);
      if (pass) begin
        n_pass++;
        if (others != '0) n_pass_other++;
      end else begin
        n_fail++;
        if (!diff_o[k]) n_fail_o++;
        if (!diff_oe[k]) n_fail_oe++;
        if (others != '0) n_fail_other++;
      end
      if (!m_check_sweep || !pass)
        push({pass ? EVT_SELFTEST_PASS : EVT_SELFTEST_FAIL, 1'b0, 7'(k), value}, 1'b0);
      if (m_check_sweep) begin
        n_sweep_checks++;
        if (!pass) n_sweep_fails++;
        if (k == N_PINS - 1) begin
          m_sweep_count = (m_sweep_count + 1) % (1 << 20);
          n_sweeps++;
          if (m_sweep_failed || !pass) n_sweep_rec_failed++;
          if (!pass) n_both_at_edge++;
          push({EVT_SWEEP, 1'b0, 6'd0, m_sweep_failed || !pass, 20'(m_sweep_count)}, 1'b1);
          m_sweep_failed = 1'b0;
        end else if (!pass) m_sweep_failed = 1'b1;
      end
    end
    sw_start  = m_due() && m_busy_left == 0;
    cmd_start = selftest_start && !m_busy();
    if (m_due() && m_busy_left > 0) n_due_busy++;
    m_check = m_inject;
    m_check_sweep = m_inject_sweep;
    m_inject = '0;
    m_inject_sweep = sw_start;
    if (sw_start) begin
      m_inject[m_sweep_pin] = 1'b1;
      sw_edge.push_back(cycles);
      sw_pin.push_back(m_sweep_pin);
      n_sweep_starts++;
      m_sweep_pin = (m_sweep_pin == N_PINS - 1) ? 0 : m_sweep_pin + 1;
      m_wait = 1;
    end else begin
      if (m_wait < WAIT_MAX) m_wait++;
      if (cmd_start) begin
        m_inject[selftest_pin] = 1'b1;
        n_cmd_starts++;
      end
    end
    if (m_busy_left > 0) m_busy_left--;
    if (sw_start || cmd_start) m_busy_left = BUSY_EDGES;
  endtask

  task automatic tick();
    #(SETTLE);
    if (reset_seen && !rst_sys) begin
      if (selftest_fail !== model_fail_now())
        fail($sformatf("selftest_fail=%b, model %b", selftest_fail, model_fail_now()));
      if (selftest_busy !== m_busy())
        fail($sformatf(
             "selftest_busy=%b, model %b (wait %0d, P %0d)",
             selftest_busy,
             m_busy(),
             m_wait,
             sweep_period
             ));
    end
    if (selftest_start && !rst_sys && last_start_edge == cycles - BUSY_EDGES - 1) n_b2b++;
    if (selftest_start && !rst_sys) last_start_edge = cycles;
    model_edge();
    clk_sys = 1'b1;
    #1;
    if (reset_seen) begin
      if (inject_mask !== m_inject) fail($sformatf("inject %h, model %h", inject_mask, m_inject));
      if (check_mask !== m_check) fail($sformatf("check %h, model %h", check_mask, m_check));
      if (int'(sweep_count) != m_sweep_count)
        fail($sformatf("sweep_count=%0d, model %0d", sweep_count, m_sweep_count));
      if (m_rec_valid !== (m_res_valid || m_sw_valid))
        fail($sformatf("m_rec_valid=%b, model %b", m_rec_valid, m_res_valid || m_sw_valid));
      else if (m_rec_valid && m_rec_data !== (offer_sweep() ? m_sw : m_res))
        fail($sformatf("record %h, model %h", m_rec_data, offer_sweep() ? m_sw : m_res));
    end
    #(CLK_HALF - 1);
    clk_sys = 1'b0;
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycles);
    #(CLK_HALF - SETTLE);
  endtask

  function automatic logic [N_PINS-1:0] rand_pins(input int pct);
    logic [N_PINS-1:0] v;
    for (int p = 0; p < N_PINS; p++) v[p] = $urandom_range(99) < pct;
    return v;
  endfunction

  // The flags the comparator would show: at a check edge mostly exactly the
  // injected pin, sometimes a missing flag; now and then other pins flagged
  // (a real disagreement, not judged).
  task automatic drive(input int start_pct, input int bad_pct, input int other_pct = -1);
    if (other_pct < 0) other_pct = bad_pct;
    // The controller never starts while the self-test is busy or the sweep
    // due.
    selftest_start = ($urandom_range(99) < start_pct) && !(reset_seen && m_busy());
    selftest_pin   = 8'($urandom_range(N_PINS - 1));
    if (!selftest_start && $urandom_range(1) == 0) selftest_pin = 8'($urandom);
    diff_o  = '0;
    diff_oe = '0;
    if ($urandom_range(99) < other_pct) begin
      diff_o  = rand_pins(3);
      diff_oe = rand_pins(3);
      if (diff_o == '0 && diff_oe == '0) diff_o[$urandom_range(N_PINS-1)] = 1'b1;
    end
    if (m_check != '0) begin
      diff_o  = diff_o | m_check;
      diff_oe = diff_oe | m_check;
      if ($urandom_range(99) < bad_pct) begin
        case ($urandom_range(
            2
        ))
          0: diff_o = diff_o & ~m_check;
          1: diff_oe = diff_oe & ~m_check;
          default: begin
            diff_o  = diff_o & ~m_check;
            diff_oe = diff_oe & ~m_check;
          end
        endcase
      end
    end
  endtask

  task automatic do_reset();
    rst_sys = 1'b1;
    drive(0, 0);
    tick();
    rst_sys = 1'b0;
  endtask

  // Sweep starts from index from on: at first, first + P, ... on pins
  // first_pin, first_pin + 1, ...
  function automatic int schedule_misses(input int from, input int first, input int period,
                                         input int first_pin);
    int bad = 0;
    for (int i = from; i < sw_edge.size(); i++) begin
      if (sw_edge[i] != first + (i - from) * period) bad++;
      if (sw_pin[i] != (first_pin + i - from) % N_PINS) bad++;
    end
    return bad;
  endfunction

  function automatic int pick_period();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return SELFTEST_MIN_PERIOD;
      2: return $urandom_range(13, 8);
      3: return $urandom_range(40, 14);
      4: return $urandom_range(400, 41);
      default: return $urandom_range(65535, 401);
    endcase
  endfunction

  initial begin
    int seg_start, seg_bad, seg_ready, seg_other, from, bad, pin_before, n_sweeps_before;
    errors = 0;
    done = 1'b0;
    // Random initial state; rst_sys from the first edge.
    rst_sys = 1'b1;
    drive(50, 50);
    tick();
    tick();
    rst_sys = 1'b0;
    // Directed: every pin in turn by command, one start every BUSY_EDGES + 1
    // edges (as soon as the busy flag allows), sweep off, sink ready: all
    // pass.
    m_rec_ready = 1'b1;
    for (int k = 0; k < N_PINS; k++) begin
      drive(0, 0, 0);
      selftest_start = 1'b1;
      selftest_pin   = 8'(k);
      tick();
      for (int i = 0; i < BUSY_EDGES; i++) begin
        drive(0, 0, 0);
        tick();
      end
    end
    if (n_pass != N_PINS || n_fail != 0)
      fail($sformatf("every-pin commands: %0d pass, %0d fail of %0d", n_pass, n_fail, N_PINS));
    $display("FIGURE selftest_n%0d_every_pin_pass value=%0d target=%0d", N_PINS, n_pass, N_PINS);
    // Another pin flagged at every check: the check still passes (judged on
    // its own pin), value bit 2 set.
    n_pass = 0;
    for (int k = 0; k < N_PINS; k++) begin
      drive(0, 0, 0);
      selftest_start = 1'b1;
      selftest_pin   = 8'(k);
      tick();
      for (int i = 0; i < BUSY_EDGES; i++) begin
        drive(0, 0, 100);
        tick();
      end
    end
    $display("FIGURE selftest_n%0d_other_pin_flagged_passes value=%0d/%0d target=all", N_PINS,
             n_pass, N_PINS);
    if (n_pass != N_PINS || n_fail != 0) fail("a check with another pin flagged did not pass");
    // Sweep from rst_sys at P = 7 and at a larger P, no commands: starts at
    // r + P, r + 2P, ... on pins 0, 1, ..., one SWEEP record per sweep.
    for (int rep = 0; rep < 2; rep++) begin
      int period = rep == 0 ? SELFTEST_MIN_PERIOD : 9 + $urandom_range(20);
      sweep_period = 16'(period);
      do_reset();
      from = sw_edge.size();
      n_sweeps_before = n_sweeps;
      for (int c = 0; c < 2 * N_PINS * period + 3; c++) begin
        drive(0, 0, 10);
        tick();
      end
      bad = schedule_misses(from, last_rst_edge + period, period, 0);
      $display("FIGURE selftest_n%0d_sweep_schedule_misses value=%0d (P=%0d, %0d starts) target=0",
               N_PINS, bad, period, sw_edge.size() - from);
      if (bad != 0 || sw_edge.size() - from != 2 * N_PINS || n_sweeps - n_sweeps_before != 2)
        fail($sformatf(
             "sweep at P=%0d: %0d misses, %0d starts, %0d sweeps",
             period,
             bad,
             sw_edge.size() - from,
             n_sweeps - n_sweeps_before
             ));
    end
    // P = 0 stops it; the sweep pin keeps its value and resumes; a lower P
    // is due at once after a long wait.
    sweep_period = 16'd20;
    for (int c = 0; c < 20 * 5 + 3; c++) begin
      drive(0, 0, 0);
      tick();
    end
    sweep_period = '0;
    pin_before = m_sweep_pin;
    from = sw_edge.size();
    for (int c = 0; c < 300; c++) begin
      drive(30, 0, 0);
      tick();
    end
    if (sw_edge.size() != from) fail("the sweep started with P = 0");
    for (int c = 0; c < BUSY_EDGES + 1; c++) begin
      drive(0, 0, 0);
      tick();
    end
    sweep_period = 16'd100;
    drive(0, 0, 0);
    tick();
    if (sw_edge.size() != from + 1 || sw_pin[from] != pin_before)
      fail("a period below the wait did not start the sweep at once on the kept pin");
    // Sweep checks that fail: SELFTEST_FAIL with bit 3; SWEEP tag bit 0 for
    // a sweep with a failed check, cleared for the next sweep.
    sweep_period = 16'(SELFTEST_MIN_PERIOD);
    do_reset();
    for (int c = 0; c < 3 * N_PINS * SELFTEST_MIN_PERIOD; c++) begin
      drive(0, c < N_PINS * SELFTEST_MIN_PERIOD ? 20 : 0, 0);
      tick();
    end
    // Wait saturation: P = 65535 is due exactly at r + 65535, and after a
    // long time off at once.
    if (LONG_WAIT) begin
      sweep_period = 16'hFFFF;
      do_reset();
      from = sw_edge.size();
      for (int c = 0; c < 65540; c++) begin
        drive(0, 0, 0);
        tick();
      end
      if (sw_edge.size() != from + 1 || sw_edge[from] != last_rst_edge + 65535)
        fail("sweep at P = 65535 not at r + 65535");
      sweep_period = '0;
      for (int c = 0; c < 65600; c++) begin
        drive(0, 0, 0);
        tick();
      end
      sweep_period = 16'hFFFF;
      from = sw_edge.size();
      drive(0, 0, 0);
      tick();
      if (sw_edge.size() != from + 1) fail("wait did not saturate at 65535");
      sweep_period = '0;
    end
    // Starts as often as allowed with the sink stalled and the sweep on:
    // drops, lost records, both records at one edge.
    m_rec_ready  = 1'b0;
    sweep_period = 16'(SELFTEST_MIN_PERIOD);
    for (int c = 0; c < 4 * N_PINS * (BUSY_EDGES + 1); c++) begin
      drive(100, 30, 5);
      tick();
    end
    m_rec_ready = 1'b1;
    for (int c = 0; c < 4; c++) begin
      drive(0, 0, 0);
      tick();
    end
    // Random segments: periods, commands, failing and other-pin flags,
    // sink, rst_sys.
    for (int c = 0; c < RUN_CYCLES; c++) begin
      if (c % SEGMENT_CYCLES == 0) begin
        seg_start = $urandom_range(100);
        seg_bad = $urandom_range(40);
        seg_other = $urandom_range(40);
        seg_ready = $urandom_range(100);
        sweep_period = 16'(pick_period());
      end
      drive(seg_start, seg_bad, seg_other);
      m_rec_ready = $urandom_range(99) < seg_ready;
      rst_sys = $urandom_range(999) < 4;
      tick();
    end
    rst_sys = 1'b0;
    $display("INFO N_PINS=%0d pass=%0d (other %0d) fail=%0d (o %0d, oe %0d, other %0d)", N_PINS,
             n_pass, n_pass_other, n_fail, n_fail_o, n_fail_oe, n_fail_other);
    $display(
        "INFO N_PINS=%0d sweep starts=%0d checks=%0d fails=%0d sweeps=%0d failed=%0d cmd=%0d due_busy=%0d",
        N_PINS, n_sweep_starts, n_sweep_checks, n_sweep_fails, n_sweeps, n_sweep_rec_failed,
        n_cmd_starts, n_due_busy);
    $display("INFO N_PINS=%0d drop=%0d (sweep %0d) lost=%0d b2b=%0d both_at_edge=%0d", N_PINS,
             n_drop, n_sweep_drop, n_lost, n_b2b, n_both_at_edge);
    if (n_fail_o == 0 || n_fail_oe == 0 || n_fail_other == 0 || n_pass_other == 0 || n_drop == 0 ||
        n_lost == 0 || n_b2b == 0 || n_sweep_fails == 0 || n_sweep_rec_failed == 0 ||
        n_due_busy == 0 || n_sweep_drop == 0)
      fail(
          "a failure kind, a drop, a lost record, a failed sweep or a delayed sweep not exercised");
    done = 1'b1;
  end

endmodule

module tb_xchk_selftest;

  localparam int N_WIDE = 256;
  bit done16, done20, done256;
  int errors16, errors20, errors256;
  int seed = 0;

  xchk_selftest_bench #(
      .N_PINS   (16),
      .LONG_WAIT(1'b1)
  ) u_bench16 (
      .done  (done16),
      .errors(errors16)
  );
  xchk_selftest_bench #(
      .N_PINS(20)
  ) u_bench20 (
      .done  (done20),
      .errors(errors20)
  );
  xchk_selftest_bench #(
      .N_PINS    (N_WIDE),
      .RUN_CYCLES(10000)
  ) u_bench256 (
      .done  (done256),
      .errors(errors256)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_selftest seed=%0d", seed);
    wait (done16 && done20 && done256);
    if (errors16 == 0 && errors20 == 0 && errors256 == 0)
      $display("PASS tb_xchk_selftest seed=%0d", seed);
    else
      $fatal(
          1,
          "FAIL tb_xchk_selftest seed=%0d: %0d + %0d + %0d errors",
          seed,
          errors16,
          errors20,
          errors256
      );
    $finish;
  end

endmodule
