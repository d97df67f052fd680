// Top-level tests of vox_xchk against the block reference model
// (xchk_model_pkg), edge by edge: out_o/out_oe, fault, s_cfg_ready and
// m_evt, plus a record scoreboard that allows a drop only where the next
// record of the same source carries lost. +test=<name> selects the scenario;
// each prints its FIGURE lines beside the targets of the architecture.

module tb_xchk_top
  import xchk_cfg_model_pkg::*;
  import xchk_model_pkg::*;
#(
    parameter int N_PINS = 16,
    parameter int SKEW = 0,
    parameter logic [N_PINS-1:0] RESET_SAFE_O = '0,
    parameter logic [N_PINS-1:0] RESET_SAFE_OE = '0,
    parameter int RESET_MISMATCH_WEIGHT = 4,
    parameter int RESET_FAULT_LIMIT = 32,
    parameter int RESET_SELFTEST_PERIOD = 0
);

  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int VHIST = 16;

  // ------------------------------------------------------------------ DUT
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic [N_PINS-1:0] a_o = '0, a_oe = '0, b_o = '0, b_oe = '0;
  wire [N_PINS-1:0] out_o, out_oe;
  wire fault;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  wire s_cfg_ready;
  wire m_evt_valid;
  logic m_evt_ready = 1'b1;
  wire [31:0] m_evt_data;

  vox_xchk #(
      .N_PINS               (N_PINS),
      .SKEW                 (SKEW),
      .RESET_SAFE_O         (RESET_SAFE_O),
      .RESET_SAFE_OE        (RESET_SAFE_OE),
      .RESET_MISMATCH_WEIGHT(RESET_MISMATCH_WEIGHT),
      .RESET_FAULT_LIMIT    (RESET_FAULT_LIMIT),
      .RESET_SELFTEST_PERIOD(RESET_SELFTEST_PERIOD)
  ) u_dut (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .a_o        (a_o),
      .a_oe       (a_oe),
      .b_o        (b_o),
      .b_oe       (b_oe),
      .out_o      (out_o),
      .out_oe     (out_oe),
      .fault      (fault),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data (s_cfg_data),
      .m_evt_valid(m_evt_valid),
      .m_evt_ready(m_evt_ready),
      .m_evt_data (m_evt_data)
  );

  // ------------------------------------------------------------------ bookkeeping
  xchk_model model;
  string test_name;
  int seed = 0;
  int errors = 0;
  int cycles = 0;
  bit reset_seen = 1'b0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES)
      $display("FAIL N_PINS=%0d SKEW=%0d edge=%0d %s", N_PINS, SKEW, cycles, msg);
  endtask

  function automatic pins_t to_pins(input logic [N_PINS-1:0] v);
    pins_t r = '0;
    r[N_PINS-1:0] = v;
    return r;
  endfunction

  // ------------------------------------------------------------------ channel stimulus
  // V is the true output stream; A(n) = V(n), B(n) = V(n - SKEW), each with
  // the fault flips of its side.
  logic [N_PINS-1:0] v_o_hist[VHIST], v_oe_hist[VHIST];
  int chg_pct = 20;  // chance per edge that V changes on some pins
  // Fault process: pins, o/oe flips, side, on length, period, repetitions.
  logic [N_PINS-1:0] fp_o = '0, fp_oe = '0;
  bit fp_side_b = 1'b1;
  int fp_len = 0, fp_period = 1, fp_reps = 0, fp_phase = 0, fp_gap = 0;
  bit fp_auto = 1'b0;  // pick new fault processes at random
  int fp_multi_pct = 30;
  // Flips scheduled for one edge (on B), by edge number.
  logic [N_PINS-1:0] sched_o[int], sched_oe[int];

  function automatic logic [N_PINS-1:0] rand_pins(input int pct);
    logic [N_PINS-1:0] v;
    for (int p = 0; p < N_PINS; p++) v[p] = $urandom_range(99) < pct;
    return v;
  endfunction

  task automatic new_fault_process();
    int npins;
    fp_o  = '0;
    fp_oe = '0;
    npins = ($urandom_range(99) < fp_multi_pct) ? $urandom_range(N_PINS, 2) : 1;
    for (int i = 0; i < npins; i++) begin
      int p = $urandom_range(N_PINS - 1);
      case ($urandom_range(
          2
      ))
        0: fp_o[p] = 1'b1;
        1: fp_oe[p] = 1'b1;
        default: begin
          fp_o[p]  = 1'b1;
          fp_oe[p] = 1'b1;
        end
      endcase
    end
    fp_side_b = $urandom_range(1);
    fp_len = ($urandom_range(3) == 0) ? $urandom_range(60, 1) : $urandom_range(6, 1);
    fp_period = fp_len + (($urandom_range(1) == 0) ? $urandom_range(8, 1) : $urandom_range(200, 1));
    fp_reps = $urandom_range(20, 1);
    fp_phase = 0;
    fp_gap = $urandom_range(300);
  endtask

  // Drive the channels for the edge about to come (edge number cycles).
  task automatic drive_channels();
    logic [N_PINS-1:0] vo, voe, fo, foe;
    vo  = v_o_hist[(cycles+VHIST-1)%VHIST];
    voe = v_oe_hist[(cycles+VHIST-1)%VHIST];
    if ($urandom_range(99) < chg_pct) begin
      vo  = vo ^ rand_pins($urandom_range(1) ? 10 : 60);
      voe = voe ^ rand_pins(10);
    end
    v_o_hist[cycles%VHIST] = vo;
    v_oe_hist[cycles%VHIST] = voe;
    fo = '0;
    foe = '0;
    if (fp_reps > 0) begin
      if (fp_gap > 0) fp_gap--;
      else begin
        if (fp_phase < fp_len) begin
          fo  = fp_o;
          foe = fp_oe;
        end
        fp_phase++;
        if (fp_phase >= fp_period) begin
          fp_phase = 0;
          fp_reps--;
        end
      end
    end else if (fp_auto) new_fault_process();
    a_o  = vo;
    a_oe = voe;
    b_o  = v_o_hist[(cycles+VHIST-SKEW)%VHIST];
    b_oe = v_oe_hist[(cycles+VHIST-SKEW)%VHIST];
    if (fp_side_b) begin
      b_o  = b_o ^ fo;
      b_oe = b_oe ^ foe;
    end else begin
      a_o  = a_o ^ fo;
      a_oe = a_oe ^ foe;
    end
    if (sched_o.exists(cycles)) begin
      b_o = b_o ^ sched_o[cycles];
      sched_o.delete(cycles);
    end
    if (sched_oe.exists(cycles)) begin
      b_oe = b_oe ^ sched_oe[cycles];
      sched_oe.delete(cycles);
    end
  endtask

  task automatic stop_faults();
    fp_auto = 1'b0;
    fp_reps = 0;
  endtask

  // ------------------------------------------------------------------ config source and sink
  logic [31:0] cfg_queue[$];
  int cfg_offer_pct = 100;
  int cfg_rand_pct = 0;  // chance per edge of a random word when the queue is empty
  int cfg_bad_pct = 20;
  int cfg_period_pct = 0;  // share of random words that write SELFTEST_PERIOD
  int sink_pct = 100;
  int stall_left = 0;
  int last_cfg_hs_edge = -1;
  logic [31:0] last_cfg_hs_word;

  task automatic cfg_source();
    if (!s_cfg_valid) begin
      if (cfg_queue.size() == 0 && cfg_rand_pct > 0 && $urandom_range(999) < cfg_rand_pct)
        cfg_queue.push_back(rand_cfg_word(N_PINS, cfg_bad_pct, cfg_period_pct, 200));
      if (cfg_queue.size() > 0 && $urandom_range(99) < cfg_offer_pct) begin
        s_cfg_valid = 1'b1;
        s_cfg_data  = cfg_queue.pop_front();
      end
    end
  endtask

  task automatic sink();
    if (stall_left > 0) begin
      stall_left--;
      m_evt_ready = 1'b0;
    end else m_evt_ready = $urandom_range(99) < sink_pct;
  endtask

  // ------------------------------------------------------------------ scoreboard
  // Records the model made since rst_sys, per source, in order, and the
  // positions in that list that the records seen so far can stand at: a
  // record without lost must be the next one made; a record with lost must
  // follow one or more made records that never showed. Several positions
  // are kept because equal records can be made more than once.
  localparam int MAX_CANDIDATES = 64;
  logic [31:0] made_list[NUM_SRC][$];
  int cand[NUM_SRC][$];
  int n_rec_seen = 0, n_rec_lost_flag = 0, n_silent_loss = 0, n_unexpected = 0, n_lost_wrong = 0;
  int n_cfg_err_seen[NUM_CODES];
  int st_pass_pin[N_PINS];
  int n_st_pass_pins = 0;
  // Self-test source records seen on m_evt, in order (for the directed
  // cases).
  logic [31:0] st_seen[$];

  task automatic scoreboard_reset();
    for (int s = 0; s < NUM_SRC; s++) begin
      made_list[s].delete();
      cand[s].delete();
      cand[s].push_back(0);
    end
  endtask

  task automatic scoreboard_take(input logic [31:0] rec);
    int src = rec_source(rec);
    int next[$];
    bit lost = rec[27];
    bit later_match = 1'b0, head_match = 1'b0;
    logic [31:0] plain = rec;
    plain[27] = 1'b0;
    n_rec_seen++;
    if (lost) n_rec_lost_flag++;
    if (rec[31:28] == REC_CFG_ERROR && rec[19:0] < NUM_CODES) n_cfg_err_seen[rec[19:0]]++;
    // PASS records per pin, from the DUT's stream.
    if (rec[31:28] == REC_ST_PASS && int'(rec[15:8]) < N_PINS) st_pass_pin[rec[15:8]]++;
    if (src == SRC_SELFTEST || rec[31:28] == REC_READBACK || rec[31:28] == REC_CFG_ERROR)
      st_seen.push_back(rec);
    foreach (cand[src][c]) begin
      int i = cand[src][c];
      if (i < made_list[src].size() && made_list[src][i] == plain) head_match = 1'b1;
      for (int j = i + 1; j < made_list[src].size(); j++)
      if (made_list[src][j] == plain) later_match = 1'b1;
      if (!lost) begin
        if (i < made_list[src].size() && made_list[src][i] == plain) next.push_back(i + 1);
      end else begin
        for (int j = i + 1; j < made_list[src].size(); j++)
        if (made_list[src][j] == plain && next.size() < MAX_CANDIDATES) next.push_back(j + 1);
      end
    end
    next = next.unique();
    if (next.size() == 0) begin
      if (!lost && later_match) begin
        n_silent_loss++;
        fail($sformatf("record %h follows dropped records of its source without lost", rec));
      end else if (lost && head_match) begin
        n_lost_wrong++;
        fail($sformatf("record %h carries lost with no record of its source dropped", rec));
      end else begin
        n_unexpected++;
        fail($sformatf("record %h on m_evt was never made by the model", rec));
      end
      // Resynchronize after a reported error.
      next.push_back(made_list[src].size());
    end
    cand[src] = next;
  endtask

  // ------------------------------------------------------------------ measurements
  int n_agree_events = 0, n_agree_late = 0;
  int n_dis_pins = 0, n_dis_not_safe = 0;
  int n_latches = 0, n_latch_offset_bad = 0;
  int model_latch_edge = -1, dut_rise_edge = -1;
  int n_resets = 0, n_post_reset_not_safe = 0, n_post_reset_checks = 0;
  int n_mismatch_out = 0, n_mismatch_evt = 0, n_mismatch_fault = 0, n_mismatch_ready = 0;
  bit prev_follow[N_PINS];
  logic [N_PINS-1:0] prev_b_o, prev_b_oe, prev_out_o, prev_out_oe;
  bit prev_fault = 1'b0;
  int since_rst_edge = 0;
  int n_mismatch_inject = 0;
  // Self-test starts by the model, with their edge and pin; the last edge
  // that sampled rst_sys.
  int sw_start_edge[$], sw_start_pin[$], cmd_start_edge[$];
  int last_rst_edge = -1;
  int last_commit_edge = -1;

  task automatic close_latch_epoch();
    if (model_latch_edge >= 0 || dut_rise_edge >= 0) begin
      n_latches++;
      if (model_latch_edge != dut_rise_edge) n_latch_offset_bad++;
    end
    model_latch_edge = -1;
    dut_rise_edge = -1;
  endtask

  // ------------------------------------------------------------------ one edge
  // One process runs every edge (stimulus, model, checks), so that the
  // scenarios below only wait for edges and set what the next edge drives.
  event edge_done;
  bit   engine_go = 1'b0;

  initial begin
    bit cfg_hs, evt_hs;
    logic [31:0] evt_rec;
    wait (engine_go);
    forever begin
      drive_channels();
      cfg_source();
      sink();
      #(SETTLE);
      cfg_hs  = s_cfg_valid && s_cfg_ready && !rst_sys;
      evt_hs  = m_evt_valid && m_evt_ready && !rst_sys && reset_seen;
      evt_rec = m_evt_data;
      if (cfg_hs) begin
        last_cfg_hs_edge = cycles;
        last_cfg_hs_word = s_cfg_data;
      end
      if (evt_hs) scoreboard_take(evt_rec);
      model.edge_step(rst_sys, to_pins(a_o), to_pins(a_oe), to_pins(b_o), to_pins(b_oe),
                      s_cfg_valid, s_cfg_data, m_evt_ready);
      if (rst_sys) begin
        reset_seen = 1'b1;
        scoreboard_reset();
        close_latch_epoch();
      end else begin
        foreach (model.made[i]) made_list[rec_source(model.made[i])].push_back(model.made[i]);
      end
      clk_sys = 1'b1;
      #1;
      if (reset_seen) check_edge();
      if (cfg_hs) s_cfg_valid = 1'b0;
      #(CLK_HALF - 1);
      clk_sys = 1'b0;
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d clk_sys cycles", cycles);
      ->edge_done;
      #(CLK_HALF - SETTLE);
    end
  end

  task automatic tick();
    @(edge_done);
  endtask

  task automatic check_edge();
    bit follow;
    if (out_o !== model.out_o[N_PINS-1:0] || out_oe !== model.out_oe[N_PINS-1:0]) begin
      n_mismatch_out++;
      fail($sformatf(
           "out o=%h oe=%h, model o=%h oe=%h",
           out_o,
           out_oe,
           model.out_o[N_PINS-1:0],
           model.out_oe[N_PINS-1:0]
           ));
    end
    if (fault !== model.fault) begin
      n_mismatch_fault++;
      fail($sformatf("fault=%b, model %b (count %0d)", fault, model.fault, model.count));
    end
    if (s_cfg_ready !== model.ready()) begin
      n_mismatch_ready++;
      fail($sformatf("s_cfg_ready=%b, model %b", s_cfg_ready, model.ready()));
    end
    if (m_evt_valid !== model.evt_v || (m_evt_valid && m_evt_data !== model.evt_d)) begin
      n_mismatch_evt++;
      fail($sformatf(
           "m_evt valid=%b data=%h, model valid=%b data=%h",
           m_evt_valid,
           m_evt_data,
           model.evt_v,
           model.evt_d
           ));
    end
    // The injector's mask against the model's (one pin or none).
    if (u_dut.inject_mask !== model_mask(model.inject_pin)) begin
      n_mismatch_inject++;
      fail($sformatf("inject_mask=%h, model pin %0d", u_dut.inject_mask, model.inject_pin));
    end
    if (model.e_sweep_start) begin
      sw_start_edge.push_back(cycles);
      sw_start_pin.push_back(model.e_start_pin);
    end
    if (model.e_cmd_start) cmd_start_edge.push_back(cycles);
    if (model.cfg.last_commit) last_commit_edge = cycles;
    if (rst_sys) begin
      n_resets++;
      last_rst_edge  = cycles;
      since_rst_edge = 0;
      n_post_reset_checks++;
      if (out_o !== RESET_SAFE_O || out_oe !== RESET_SAFE_OE) n_post_reset_not_safe++;
      for (int p = 0; p < N_PINS; p++) prev_follow[p] = 1'b0;
    end else begin
      since_rst_edge++;
      // Safe for SKEW edges after rst_sys, from the DUT alone.
      if (since_rst_edge <= SKEW)
        for (int p = 0; p < N_PINS; p++)
        if (model.e_inject != p) begin
          n_post_reset_checks++;
          if (out_o[p] !== model.e_safe_o[p] || out_oe[p] !== model.e_safe_oe[p])
            n_post_reset_not_safe++;
        end
      // A disagreeing pin is safe after its compare edge, every time.
      for (int p = 0; p < N_PINS; p++)
      if (model.e_disagree[p]) begin
        n_dis_pins++;
        if (out_o[p] !== model.e_safe_o[p] || out_oe[p] !== model.e_safe_oe[p]) n_dis_not_safe++;
      end
      // Agreement to output: a change of B that agrees with A (presented
      // SKEW edges earlier) shows after this edge and not before.
      for (int p = 0; p < N_PINS; p++) begin
        follow = model.e_valid && !model.e_disagree[p] && model.e_inject != p && !model.e_force;
        if (follow && prev_follow[p] && (b_o[p] != prev_b_o[p] || b_oe[p] != prev_b_oe[p])) begin
          n_agree_events++;
          if (out_o[p] !== b_o[p] || out_oe[p] !== b_oe[p] || prev_out_o[p] !== prev_b_o[p] ||
              prev_out_oe[p] !== prev_b_oe[p])
            n_agree_late++;
        end
        prev_follow[p] = follow;
      end
      if (model.e_latch) model_latch_edge = cycles;
      if (fault && !prev_fault) dut_rise_edge = cycles;
    end
    prev_b_o = b_o;
    prev_b_oe = b_oe;
    prev_out_o = out_o;
    prev_out_oe = out_oe;
    prev_fault = fault && !rst_sys;
  endtask

  function automatic logic [N_PINS-1:0] model_mask(input int pin);
    logic [N_PINS-1:0] m = '0;
    if (pin >= 0) m[pin] = 1'b1;
    return m;
  endfunction

  // ------------------------------------------------------------------ utilities
  task automatic run(input int n);
    for (int i = 0; i < n; i++) tick();
  endtask

  task automatic do_reset(input int len);
    rst_sys = 1'b1;
    run(len);
    rst_sys = 1'b0;
  endtask

  // Send the queued words and wait until they are applied and their records
  // have left.
  task automatic cfg_flush();
    int guard = 0;
    int rand_pct = cfg_rand_pct;
    cfg_rand_pct = 0;
    while (cfg_queue.size() > 0 || s_cfg_valid || model.cfg.in_valid || model.cfg.rec_valid) begin
      tick();
      guard++;
      if (guard > 20000) begin
        fail("config words not taken");
        break;
      end
    end
    cfg_rand_pct = rand_pct;
  endtask

  task automatic commit_limits(input int w, input int l);
    cfg_queue.push_back({IDX_WEIGHT, 16'd0, 8'(w)});
    cfg_queue.push_back({IDX_LIMIT, 8'd0, 16'(l)});
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_flush();
  endtask

  task automatic quiet_channels(input int n);
    stop_faults();
    run(n);
  endtask

  // Wait until the model's counter is empty (channels agreeing).
  task automatic drain_counter();
    int guard = 0;
    stop_faults();
    while (model.count != 0) begin
      tick();
      guard++;
      if (guard > 70000) begin
        fail("counter never drained");
        break;
      end
    end
  endtask

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  // ------------------------------------------------------------------ scenarios
  // Random channel streams with single- and multi-pin faults of random length
  // and recurrence, random config, self-tests, sink and resets.
  task automatic test_random(input int segments, input int seg_len);
    int w, l;
    fp_auto = 1'b1;
    for (int s = 0; s < segments; s++) begin
      chg_pct = $urandom_range(60);
      fp_multi_pct = $urandom_range(60);
      sink_pct = $urandom_range(100, 20);
      cfg_rand_pct = $urandom_range(50);
      cfg_bad_pct = $urandom_range(30);
      if (model.fault || $urandom_range(3) == 0) do_reset($urandom_range(3, 1));
      if ($urandom_range(1)) begin
        w = $urandom_range(1) ? $urandom_range(8, 1) : $urandom_range(255, 1);
        l = $urandom_range(1) ? $urandom_range(80, w) : $urandom_range(65535, w);
        commit_limits(w, l);
      end
      for (int i = 0; i < seg_len; i++) begin
        if ($urandom_range(999) < 5)
          cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'($urandom_range(N_PINS - 1))});
        if ($urandom_range(9999) < 5) do_reset($urandom_range(4, 1));
        if ($urandom_range(999) < 2) stall_left = $urandom_range(200, 10);
        tick();
      end
    end
    stop_faults();
    cfg_rand_pct = 0;
  endtask

  // Persistent disagreement from an empty counter latches at exactly
  // n + ceil(L / W); one edge shorter never latches.
  int n_latch_trials = 0, n_latch_formula_bad = 0, n_short_latched = 0, n_short_trials = 0;
  task automatic test_latch();
    int pairs_w[7] = '{RESET_MISMATCH_WEIGHT, 1, 3, 7, 255, 16, 2};
    int pairs_l[7] = '{RESET_FAULT_LIMIT, 1, 40, 7, 65535, 100, 2001};
    int w, l, k, n0, p, expect_edge;
    for (int t = 0; t < $size(pairs_w); t++) begin
      w = pairs_w[t];
      l = pairs_l[t];
      k = ceil_div(l, w);
      for (int shorter = 0; shorter < 2; shorter++) begin
        if (shorter && k == 1) continue;
        do_reset(2);
        chg_pct = 20;
        quiet_channels(SKEW + 4);
        if (t > 0) commit_limits(w, l);
        drain_counter();
        quiet_channels(3);
        p = $urandom_range(N_PINS - 1);
        n0 = cycles;  // compare edge of the first disagreement
        expect_edge = n0 + k;
        for (int e = 0; e < (shorter ? k - 1 : k + 5); e++) begin
          if ($urandom_range(1)) sched_o[cycles] = 1 << p;
          else sched_oe[cycles] = 1 << p;
          tick();
        end
        quiet_channels(shorter ? (k - 1) * w + 20 : 4);
        if (shorter) begin
          n_short_trials++;
          if (model.fault || fault) n_short_latched++;
        end else begin
          n_latch_trials++;
          if (model_latch_edge != expect_edge || dut_rise_edge != expect_edge) begin
            n_latch_formula_bad++;
            fail($sformatf(
                 "W=%0d L=%0d: latch expected at edge %0d, model %0d, DUT %0d",
                 w,
                 l,
                 expect_edge,
                 model_latch_edge,
                 dut_rise_edge
                 ));
          end
        end
      end
    end
    $display("FIGURE top_latch_edge_vs_n_plus_ceil_L_over_W value=%0d/%0d off target=0",
             n_latch_formula_bad, n_latch_trials);
    $display("FIGURE top_latch_one_edge_short_latched value=%0d/%0d target=0", n_short_latched,
             n_short_trials);
    if (n_short_latched != 0) fail("a disagreement one edge shorter than the limit allows latched");
  endtask

  // Single-edge disagreements every P edges: P = W (above the leak rate)
  // latches, P = W + 1 (at it) never does.
  int n_leak_fast = 0, n_leak_fast_latched = 0, n_leak_slow = 0, n_leak_slow_latched = 0;
  task automatic test_leak();
    int pairs_w[5] = '{RESET_MISMATCH_WEIGHT, 2, 8, 1, 5};
    int pairs_l[5] = '{RESET_FAULT_LIMIT, 20, 100, 5, 300};
    int w, l, period, bound, p, latched_after;
    for (int t = 0; t < $size(pairs_w); t++) begin
      w = pairs_w[t];
      l = pairs_l[t];
      for (int slow = 0; slow < 2; slow++) begin
        period = w + slow;
        do_reset(2);
        quiet_channels(SKEW + 4);
        if (t > 0) commit_limits(w, l);
        drain_counter();
        p = $urandom_range(N_PINS - 1);
        // Net +1 per period at P = W: from empty, the count passes L - W
        // within (L - W + 1) periods.
        bound = slow ? 40 * l + 2000 : (l + 2) * period + 10;
        latched_after = -1;
        for (int e = 0; e < bound; e++) begin
          if (e % period == 0) sched_o[cycles] = 1 << p;
          tick();
          if (fault && latched_after < 0) latched_after = e;
          if (!slow && fault) break;
        end
        if (slow) begin
          n_leak_slow++;
          if (fault || model.fault) n_leak_slow_latched++;
        end else begin
          n_leak_fast++;
          if (fault) n_leak_fast_latched++;
        end
        $display("INFO leak W=%0d L=%0d period=%0d: %s", w, l, period,
                 latched_after >= 0 ? $sformatf("latched after %0d edges", latched_after + 1)
                 : $sformatf("no latch in %0d edges", bound));
      end
    end
    $display("FIGURE top_leak_period_W_latched value=%0d/%0d target=all", n_leak_fast_latched,
             n_leak_fast);
    $display("FIGURE top_leak_period_W_plus_1_latched value=%0d/%0d target=0", n_leak_slow_latched,
             n_leak_slow);
    if (n_leak_fast_latched != n_leak_fast)
      fail("a disagreement above the leak rate did not latch");
    if (n_leak_slow_latched != 0) fail("a disagreement at the leak rate latched");
  endtask

  // Self-test of every pin while the channels agree; another pin
  // disagreeing at the injected compare neither fails nor passes the
  // self-test (it passes on its own pin, bit 2 set) and is counted; the rate
  // bound; the blind spot; a self-test while latched.
  task automatic test_selftest();
    int h, k, other, pass_before;
    int n_flood_injections = 0, last_inject = -1, min_inject_gap = 1000000;
    int n_other_trials = 0, n_other_passed = 0, n_other_model_ok = 0;
    logic [31:0] seen[$];
    do_reset(2);
    chg_pct = 30;
    quiet_channels(SKEW + 4);
    // Spaced, then back to back.
    for (int k2 = 0; k2 < N_PINS; k2++) begin
      cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'(k2)});
      cfg_flush();
      run(SELFTEST_BUSY_EDGES + 1);
    end
    for (int k2 = N_PINS - 1; k2 >= 0; k2--) cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'(k2)});
    cfg_flush();
    run(SELFTEST_BUSY_EDGES + 2);
    if (model.fault || fault) fail("self-tests on agreeing channels latched the fault");
    // Another pin disagreeing at the injected compare (edge h + 2): the
    // self-test judges its own pin only, so it passes with value bit 2 set;
    // the other pin goes safe (checked every edge) and the counter counts
    // the compare (+W at h + 3); no fault from one disagreement.
    for (int rep = 0; rep < 4; rep++) begin
      drain_counter();
      run(SELFTEST_BUSY_EDGES + 1);
      k = $urandom_range(N_PINS - 1);
      other = (k + 1 + $urandom_range(N_PINS - 2)) % N_PINS;
      st_seen.delete();
      s_cfg_valid = 1'b1;
      s_cfg_data  = {IDX_SELFTEST, 16'd0, 8'(k)};
      while (s_cfg_valid) begin
        tick();
        if (!s_cfg_valid) h = cycles - 1;
      end
      if (rep % 2 == 0) sched_o[h+2] = 1 << other;
      else sched_oe[h+2] = 1 << other;
      run(2);  // through edge h + 2
      tick();  // edge h + 3: check and count
      n_other_trials++;
      if (model.e_st_check && model.e_st_pass && model.e_st_other && model.e_disc &&
          model.count == model.cfg.act_w)
        n_other_model_ok++;
      run(8);
      if (st_seen.size() == 1 && st_seen[0][31:28] == REC_ST_PASS && st_seen[0][2] &&
          !st_seen[0][3] && int'(st_seen[0][15:8]) == k && !fault)
        n_other_passed++;
      else
        fail($sformatf(
             "self-test of pin %0d with pin %0d disagreeing: %0d records, first %h",
             k,
             other,
             st_seen.size(),
             st_seen.size() ? st_seen[0] : 32'd0
             ));
    end
    $display("FIGURE top_selftest_other_pin_disagreeing_passes_with_bit2 value=%0d/%0d target=all",
             n_other_passed, n_other_trials);
    $display("FIGURE top_selftest_other_pin_disagreeing_counted value=%0d/%0d target=all",
             n_other_model_ok, n_other_trials);
    if (n_other_model_ok != n_other_trials)
      fail("the model did not count another pin's disagreement at the injected compare");
    // Rate bound: SELFTEST words on pin k without a gap while pin k really
    // disagrees on every edge: injections at least SELFTEST_PERIOD edges
    // apart, and the real disagreement still latches the fault.
    do_reset(2);
    quiet_channels(SKEW + 4);
    fp_o = '0;
    fp_o[k] = 1'b1;
    fp_oe = '0;
    fp_side_b = 1'b1;
    fp_len = 1000000;
    fp_period = 1000001;
    fp_reps = 1;
    fp_phase = 0;
    fp_gap = 0;
    for (int e = 0; e < 700; e++) begin
      if (cfg_queue.size() == 0) cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'(k)});
      tick();
      if (model.e_inject >= 0) begin
        n_flood_injections++;
        if (last_inject >= 0 && cycles - last_inject < min_inject_gap)
          min_inject_gap = cycles - last_inject;
        last_inject = cycles;
      end
    end
    stop_faults();
    cfg_flush();
    $display(
        "FIGURE top_selftest_flood_min_edges_between_injections value=%0d (%0d injections) target=>=7",
        min_inject_gap, n_flood_injections);
    $display("FIGURE top_selftest_flood_real_disagreement_latched value=%0d target=1", fault);
    if (min_inject_gap < 7 || n_flood_injections == 0)
      fail("SELFTEST flood: injections closer than SELFTEST_PERIOD");
    if (!fault) fail("SELFTEST flood: a real disagreement on the tested pin did not latch");
    // Blind spot: pin k itself disagreeing at h + 2 is not seen.
    do_reset(2);
    quiet_channels(SKEW + 4);
    s_cfg_valid = 1'b1;
    s_cfg_data  = {IDX_SELFTEST, 16'd0, 8'(k)};
    while (s_cfg_valid) begin
      tick();
      if (!s_cfg_valid) h = cycles - 1;
    end
    sched_oe[h+2] = 1 << k;
    run(6);
    if (model.fault || fault) fail("blind-spot disagreement latched the fault");
    // While latched: the record is still made.
    commit_limits(1, 1);
    sched_o[cycles+2] = 1 << other;
    run(4);
    cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'(k)});
    cfg_flush();
    run(6);
    if (!fault) fail("fault not latched for the self-test-while-latched case");
  endtask

  // COMMIT refused while latched (code 4, also with limit below weight);
  // atomic otherwise: every pin takes the new safe set at one edge.
  int n_locked_tries = 0, n_locked_refused = 0, n_atomic = 0, n_atomic_good = 0;
  int n_latch_edge_commits = 0, n_latch_edge_refused = 0;
  task automatic test_commit();
    int h, x;
    logic [N_PINS-1:0] old_o, old_oe, new_o, new_oe;
    int locked_before;
    bit atomic_ok;
    // Atomic commits: all pins disagreeing, W = 1 and L = 65535 so that no
    // fault latches; the outputs show the safe set.
    for (int rep = 0; rep < 6; rep++) begin
      do_reset(2);
      quiet_channels(SKEW + 4);
      commit_limits(1, 65535);
      fp_o = {N_PINS{1'b1}};
      fp_oe = '0;
      fp_side_b = 1'b1;
      fp_len = 1000000;
      fp_period = 1000001;
      fp_reps = 1;
      fp_phase = 0;
      fp_gap = 0;
      run(SKEW + 4);
      old_o  = out_o;
      old_oe = out_oe;
      new_o  = rand_pins(50);
      new_oe = rand_pins(50);
      for (int b = 0; b < (N_PINS + 15) / 16; b++) begin
        cfg_queue.push_back({8'(b), 8'd0, 16'(new_o >> (16 * b))});
        cfg_queue.push_back({8'h10 + 8'(b), 8'd0, 16'(new_oe >> (16 * b))});
      end
      cfg_queue.push_back({IDX_WEIGHT, 16'd0, 8'($urandom_range(3, 1))});
      cfg_queue.push_back({IDX_LIMIT, 8'd0, 16'(60000)});
      while (cfg_queue.size() > 0 || s_cfg_valid) tick();
      s_cfg_valid = 1'b1;
      s_cfg_data  = {IDX_COMMIT, 24'd0};
      while (s_cfg_valid) begin
        tick();
        if (!s_cfg_valid) h = cycles - 1;
      end
      // Applied at x = h + 1; the outputs use it from x + 1.
      x = h + 1;
      if (cycles != x) fail("commit bookkeeping");
      tick();  // edge x
      n_atomic++;
      atomic_ok = 1'b1;
      if (out_o !== old_o || out_oe !== old_oe) begin
        atomic_ok = 1'b0;
        fail("outputs changed at the COMMIT's apply edge");
      end
      tick();  // edge x + 1
      if (out_o === new_o && out_oe === new_oe) n_atomic_good += atomic_ok;
      else begin
        fail($sformatf(
             "after the commit: out o=%h oe=%h, new safe o=%h oe=%h", out_o, out_oe, new_o, new_oe
             ));
      end
      stop_faults();
      run(4);
    end
    // Locked: latch, then COMMITs of every kind of shadow are refused.
    do_reset(2);
    quiet_channels(SKEW + 4);
    commit_limits(1, 1);
    sched_o[cycles+1] = 1;
    run(SKEW + 6);
    if (!fault) fail("fault did not latch for the locked case");
    locked_before = model.cfg.commits_refused_locked;
    for (int t = 0; t < 8; t++) begin
      case (t % 4)
        0: cfg_queue.push_back({IDX_WEIGHT, 24'd9});
        1: cfg_queue.push_back({IDX_LIMIT, 24'd2});  // below the weight: still code 4
        2: cfg_queue.push_back({8'h00, 8'd0, 16'(rand_pins(50))});
        default: ;
      endcase
      cfg_queue.push_back({IDX_COMMIT, 24'd0});
      n_locked_tries++;
      cfg_flush();
    end
    n_locked_refused = model.cfg.commits_refused_locked - locked_before;
    // A COMMIT applied at the very edge that latches the fault is refused:
    // the latched fault keeps the safe set active when it latched.
    for (int rep = 0; rep < 4; rep++) begin
      do_reset(2);
      quiet_channels(SKEW + 4);
      commit_limits(1, 1);
      cfg_queue.push_back({IDX_LIMIT, 24'd5});
      cfg_queue.push_back({8'h00, 8'd0, 16'(rand_pins(50))});
      cfg_flush();
      run(2);
      locked_before = model.cfg.commits_refused_locked;
      // Disagreement at compare edge h, latch at h + 1 = the COMMIT's apply
      // edge.
      sched_o[cycles] = 1 << $urandom_range(N_PINS - 1);
      h = cycles;
      s_cfg_valid = 1'b1;
      s_cfg_data = {IDX_COMMIT, 24'd0};
      tick();
      if (s_cfg_valid) fail("COMMIT not taken at once");
      run(2);
      n_latch_edge_commits++;
      if (model.cfg.commits_refused_locked == locked_before + 1 && fault) n_latch_edge_refused++;
      cfg_flush();
    end
    $display("FIGURE top_commit_at_latching_edge_refused value=%0d/%0d (code 4) target=all",
             n_latch_edge_refused, n_latch_edge_commits);
    if (n_latch_edge_refused != n_latch_edge_commits)
      fail("a COMMIT applied at the latching edge was not refused");
    cfg_queue.push_back({8'hA0, 24'd0});
    cfg_queue.push_back({8'hA1, 24'd0});
    cfg_queue.push_back({8'hB0, 24'd0});
    cfg_flush();
    run(4);
    $display("FIGURE top_commit_refused_while_latched value=%0d/%0d (code 4) target=all",
             n_locked_refused, n_locked_tries);
    $display("FIGURE top_commit_atomic_all_pins_one_edge value=%0d/%0d target=all", n_atomic_good,
             n_atomic);
    if (n_atomic_good != n_atomic) fail("a COMMIT did not reach every pin at one edge");
    if (n_locked_refused != n_locked_tries) fail("a COMMIT went through while latched");
  endtask

  // Every reject code through the top level.
  task automatic test_badcfg();
    do_reset(2);
    quiet_channels(SKEW + 4);
    // 1, 2, 3 each followed by a COMMIT (5); 6; then 4 while latched.
    cfg_queue.push_back({8'h33, 24'd0});
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'(N_PINS)});
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_queue.push_back({IDX_LIMIT, 24'd0});
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_queue.push_back({IDX_WEIGHT, 24'd50});
    cfg_queue.push_back({IDX_LIMIT, 24'd49});
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_queue.push_back({8'hC0 + IDX_STATUS, 24'd0});
    cfg_queue.push_back({8'h80 + IDX_STATUS, 24'd0});
    cfg_queue.push_back({IDX_DISCARD, 24'd0});
    // 7: a SELFTEST while the self-test is busy (no poison: the COMMIT
    // after it goes through).
    cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'(N_PINS - 1)});
    cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'd0});
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_flush();
    commit_limits(1, 1);
    sched_o[cycles+1] = 1;
    run(SKEW + 6);
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_flush();
    // The refusal's record must leave m_evt before the rst_sys below.
    while (model.evt_v) tick();
    // Random words, a third of them rejected, with the sink stalling.
    do_reset(2);
    cfg_bad_pct = 35;
    cfg_rand_pct = 600;
    sink_pct = 60;
    fp_auto = 1'b1;
    run(6000);
    stop_faults();
    cfg_rand_pct = 0;
    cfg_flush();
    for (int c = 1; c < NUM_CODES; c++)
      $display(
          "FIGURE top_cfg_error_code_%0d_records value=%0d (each as the model) target=>=1",
          c,
          n_cfg_err_seen[c]
      );
    for (int c = 1; c < NUM_CODES; c++)
      if (n_cfg_err_seen[c] == 0) fail($sformatf("reject code %0d never seen on m_evt", c));
  endtask

  // rst_sys in operation at random points: faults, self-tests, records and
  // config words in flight.
  task automatic test_reset();
    fp_auto = 1'b1;
    cfg_rand_pct = 200;
    sink_pct = 50;
    for (int r = 0; r < 150; r++) begin
      if ($urandom_range(1))
        cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'($urandom_range(N_PINS - 1))});
      if ($urandom_range(2) == 0) commit_limits($urandom_range(4, 1), $urandom_range(30, 4));
      run($urandom_range(200, 1));
      do_reset($urandom_range(1) ? 1 : $urandom_range(10, 2));
    end
    stop_faults();
    cfg_rand_pct = 0;
    $display("FIGURE top_reset_outputs_not_safe_for_skew_edges value=%0d/%0d target=0",
             n_post_reset_not_safe, n_post_reset_checks);
    if (n_post_reset_not_safe != 0) fail("an output not safe in the SKEW edges after rst_sys");
  endtask

  // Back-pressure: long and random sink stalls while records are made fast.
  task automatic test_backpressure();
    int w, h, k, other, drops_before;
    // Directed: a MISMATCH dropped at the edge that latches the fault; the
    // FAULT record takes the lost flag. The sink stalls while two first
    // disagreements fill the output register and the MISMATCH slot; then a
    // COMMIT makes L = W, so that the next first disagreement latches at the
    // edge that makes its MISMATCH. (A self-test on its own pin cannot fail
    // in a working block, so the limit latches here.)
    for (int rep = 0; rep < 3; rep++) begin
      do_reset(2);
      quiet_channels(SKEW + 4);
      commit_limits(1, 1000);
      run(3);  // the COMMIT record leaves the output register
      stall_left = 1000;
      k = $urandom_range(N_PINS - 1);
      other = (k + 1 + $urandom_range(N_PINS - 2)) % N_PINS;
      drops_before = model.drops[SRC_BUCKET];
      sched_o[cycles+1] = 1 << other;
      run(4);
      sched_oe[cycles+1] = 1 << other;
      run(4);
      w = $urandom_range(8, 1);
      cfg_queue.push_back({IDX_WEIGHT, 16'd0, 8'(w)});
      cfg_queue.push_back({IDX_LIMIT, 8'd0, 16'(w)});
      cfg_queue.push_back({IDX_COMMIT, 24'd0});
      h = 0;
      while ((model.cfg.act_l != w || cfg_queue.size() > 0 || s_cfg_valid) && h < 100) begin
        tick();
        h++;
      end
      drain_counter();
      sched_o[cycles+1] = 1 << k;
      run(4);
      if (!model.fault || !model.flt_v || !model.flt_d[27] || model.mis_v == 1'b0)
        fail("directed same-edge drop: the model has no FAULT record with lost");
      if (model.drops[SRC_BUCKET] == drops_before || model.lost_b)
        fail("directed same-edge drop: no MISMATCH dropped at the latching edge");
      stall_left = 0;
      run(10);
    end
    fp_auto = 1'b1;
    for (int s = 0; s < 40; s++) begin
      do_reset(1);
      w = $urandom_range(3, 1);
      commit_limits(w, $urandom_range(400, 100));
      sink_pct = $urandom_range(60, 0);
      cfg_rand_pct = 100;
      cfg_bad_pct = 10;
      for (int i = 0; i < 800; i++) begin
        if ($urandom_range(99) < 3)
          cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'($urandom_range(N_PINS - 1))});
        if ($urandom_range(999) < 5) stall_left = $urandom_range(300, 20);
        tick();
      end
      sink_pct = 100;
      stall_left = 0;
      cfg_rand_pct = 0;
      run(40);
    end
    stop_faults();
    $display("INFO records dropped by the model: bucket %0d selftest %0d of made %0d %0d",
             model.drops[SRC_BUCKET], model.drops[SRC_SELFTEST], model.made_count[SRC_BUCKET],
             model.made_count[SRC_SELFTEST]);
    if (model.drops[SRC_BUCKET] + model.drops[SRC_SELFTEST] == 0) fail("no record was dropped");
  endtask

  // ------------------------------------------------------------------ sweep
  task automatic commit_period(input int period);
    cfg_queue.push_back({IDX_PERIOD, 8'd0, 16'(period)});
    cfg_queue.push_back({IDX_COMMIT, 24'd0});
    cfg_flush();
  endtask

  // Sweep starts since index from: at edges first, first + P, ... on pins
  // first_pin, first_pin + 1, ... (mod N_PINS); counts the misses.
  function automatic int sweep_schedule_misses(input int from, input int first, input int period,
                                               input int first_pin);
    int bad = 0;
    for (int i = from; i < sw_start_edge.size(); i++) begin
      if (sw_start_edge[i] != first + (i - from) * period) bad++;
      if (sw_start_pin[i] != (first_pin + i - from) % N_PINS) bad++;
    end
    return bad;
  endfunction

  // The hardware sweep: starts at r + P, r + 2P, ... on pins 0, 1, ... with
  // no software; SWEEP records with the count, READ of 0x33 and of 0x22;
  // commanded SELFTEST words refused with code 7 while the sweep is due or
  // the injector busy, the sweep delayed by at most 6 edges; P = 7 refuses
  // every SELFTEST; a lower P due at once; P = 0 stops it and the sweep pin
  // resumes; the sweep while latched; rst_sys restarts it from pin 0.
  task automatic test_sweep();
    int period, from, first, bad, n_sweep_rec, last_count, gap_max, n_cmd_ok, refused_before;
    int n_pins_tested, x, pin_before, n_st7;
    int tested[N_PINS];
    // From reset, with the reset period (only where it is nonzero).
    if (RESET_SELFTEST_PERIOD != 0) begin
      do_reset(2);
      chg_pct = 30;
      from = sw_start_edge.size();
      run(2 * N_PINS * RESET_SELFTEST_PERIOD + 20);
      bad = sweep_schedule_misses(from, last_rst_edge + RESET_SELFTEST_PERIOD,
                                  RESET_SELFTEST_PERIOD, 0);
      $display(
          "FIGURE top_sweep_reset_period_schedule_misses value=%0d (%0d starts, P=%0d) target=0",
          bad, sw_start_edge.size() - from, RESET_SELFTEST_PERIOD);
      if (bad != 0 || sw_start_edge.size() - from < 2 * N_PINS)
        fail("sweep from the reset period off its schedule");
    end
    // A committed period, no commands: every pin once in N_PINS x P edges.
    do_reset(2);
    chg_pct = 30;
    quiet_channels(SKEW + 4);
    period = 14 + $urandom_range(20);
    from   = sw_start_edge.size();
    st_seen.delete();
    commit_period(period);
    // Wait counts from the reset edge r, so with the commit applied at edge
    // x the first start is at r + P, or at x + 1 if that is later.
    x = last_commit_edge;
    first = (x + 1 > last_rst_edge + period) ? x + 1 : last_rst_edge + period;
    for (int p = 0; p < N_PINS; p++) tested[p] = 0;
    run(3 * N_PINS * period + 10);
    bad = sweep_schedule_misses(from, first, period, 0);
    if (sw_start_edge.size() - from < 3 * N_PINS) bad++;
    for (int i = from; i < sw_start_edge.size(); i++)
      if (sw_start_edge[i] < sw_start_edge[from] + N_PINS * period) tested[sw_start_pin[i]]++;
    n_pins_tested = 0;
    for (int p = 0; p < N_PINS; p++) if (tested[p] == 1) n_pins_tested++;
    $display("FIGURE top_sweep_every_pin_once_in_N_times_P value=%0d/%0d (P=%0d) target=all",
             n_pins_tested, N_PINS, period);
    $display("FIGURE top_sweep_schedule_misses value=%0d (%0d starts) target=0", bad,
             sw_start_edge.size() - from);
    if (bad != 0 || n_pins_tested != N_PINS) fail("sweep schedule or pin order wrong");
    // SWEEP records: counts 1, 2, 3 in order, tag 0; no SELFTEST record for
    // a passing sweep check.
    n_sweep_rec = 0;
    last_count  = 0;
    foreach (st_seen[i]) begin
      if (st_seen[i][31:28] == REC_SWEEP) begin
        n_sweep_rec++;
        if (int'(st_seen[i][19:0]) != last_count + 1 || st_seen[i][26:20] != 0)
          fail($sformatf("SWEEP record %h after count %0d", st_seen[i], last_count));
        last_count = int'(st_seen[i][19:0]);
      end else if (st_seen[i][31:28] == REC_ST_PASS || st_seen[i][31:28] == REC_ST_FAIL)
        fail($sformatf("a passing sweep check made record %h", st_seen[i]));
    end
    $display("FIGURE top_sweep_records value=%0d (counts 1 to %0d) target=3", n_sweep_rec,
             last_count);
    if (n_sweep_rec != 3) fail("not one SWEEP record per completed sweep");
    // READ of the sweep count and of the period, active and shadow.
    cfg_queue.push_back({8'h80 + IDX_SWEEP_COUNT, 24'd0});
    cfg_queue.push_back({8'h80 + IDX_PERIOD, 24'd0});
    cfg_queue.push_back({8'hC0 + IDX_PERIOD, 24'd0});
    cfg_queue.push_back({IDX_PERIOD, 24'd0});
    cfg_queue.push_back({8'hC0 + IDX_PERIOD, 24'd0});
    cfg_queue.push_back({IDX_DISCARD, 24'd0});
    cfg_flush();
    // Commanded SELFTEST words at random times: each is refused with code 7
    // while the sweep is due or the injector busy, else passes; the sweep
    // is delayed by at most 6 edges.
    from = sw_start_edge.size();
    refused_before = model.cfg.code_count[ERR_SELFTEST_BUSY];
    n_cmd_ok = cmd_start_edge.size();
    for (int i = 0; i < 40 * period; i++) begin
      if (cfg_queue.size() == 0 && $urandom_range(99) < 30)
        cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'($urandom_range(N_PINS - 1))});
      tick();
    end
    cfg_flush();
    gap_max = 0;
    for (int i = from + 1; i < sw_start_edge.size(); i++)
      if (sw_start_edge[i] - sw_start_edge[i-1] > gap_max)
        gap_max = sw_start_edge[i] - sw_start_edge[i-1];
    n_st7 = model.cfg.code_count[ERR_SELFTEST_BUSY] - refused_before;
    n_cmd_ok = cmd_start_edge.size() - n_cmd_ok;
    $display("FIGURE top_sweep_with_commands_max_start_gap value=%0d (P=%0d) target=<=%0d",
             gap_max, period, period + SELFTEST_BUSY_EDGES);
    $display("INFO sweep with commands: %0d commanded starts, %0d refused with code 7", n_cmd_ok,
             n_st7);
    if (gap_max > period + SELFTEST_BUSY_EDGES || gap_max < period)
      fail("sweep start delayed beyond P + 6 by commanded self-tests");
    if (n_cmd_ok == 0 || n_st7 == 0) fail("commanded self-tests beside the sweep not exercised");
    // P = 7: the sweep takes every seventh edge; every SELFTEST is refused.
    commit_period(SELFTEST_MIN_PERIOD);
    run(SELFTEST_BUSY_EDGES + 2);
    refused_before = model.cfg.code_count[ERR_SELFTEST_BUSY];
    n_cmd_ok = cmd_start_edge.size();
    for (int i = 0; i < 12; i++) begin
      cfg_queue.push_back({IDX_SELFTEST, 16'd0, 8'($urandom_range(N_PINS - 1))});
      cfg_flush();
      run($urandom_range(7));
    end
    n_st7 = model.cfg.code_count[ERR_SELFTEST_BUSY] - refused_before;
    $display("FIGURE top_sweep_p7_selftest_refused value=%0d/12 (code 7) target=all", n_st7);
    if (n_st7 != 12 || cmd_start_edge.size() != n_cmd_ok) fail("a SELFTEST got through at P = 7");
    // P = 0 stops new starts; the sweep pin keeps its value and resumes.
    commit_period(0);
    run(SELFTEST_BUSY_EDGES);
    from = sw_start_edge.size();
    pin_before = model.sweep_pin;
    run(400);
    if (sw_start_edge.size() != from) fail("the sweep started with P = 0");
    // A lower P is due at once: wait has grown past it (commit at edge x,
    // start at x + 1).
    commit_period(20);
    x = last_commit_edge;
    run(2);
    if (sw_start_edge.size() == from || sw_start_pin[from] != pin_before)
      fail($sformatf(
           "resumed sweep: %0d starts, pin %0d, expected pin %0d",
           sw_start_edge.size() - from,
           sw_start_edge.size() > from ? sw_start_pin[from] : -1,
           pin_before
           ));
    else if (sw_start_edge[from] != x + 1)
      fail($sformatf(
           "a lower P not due at once: start at %0d, commit near %0d", sw_start_edge[from], x));
    // While latched: the sweep goes on and its SWEEP records still come.
    commit_limits(1, 1);
    sched_o[cycles+1] = 1 << $urandom_range(N_PINS - 1);
    run(SKEW + 6);
    if (!fault) fail("no latch for the sweep-while-latched case");
    from = sw_start_edge.size();
    st_seen.delete();
    run(N_PINS * 20 + 40);
    n_sweep_rec = 0;
    foreach (st_seen[i]) if (st_seen[i][31:28] == REC_SWEEP) n_sweep_rec++;
    if (sw_start_edge.size() - from < N_PINS || n_sweep_rec == 0)
      fail("the sweep stopped while the fault is latched");
    // rst_sys restarts the sweep at pin 0 (and clears the count).
    do_reset(1);
    commit_period(15);
    from = sw_start_edge.size();
    run(60);
    if (sw_start_edge.size() == from || sw_start_pin[from] != 0)
      fail("the sweep did not restart at pin 0 after rst_sys");
    cfg_queue.push_back({8'h80 + IDX_SWEEP_COUNT, 24'd0});
    cfg_flush();
    // Random traffic with the sweep on and random periods in the words.
    fp_auto = 1'b1;
    cfg_rand_pct = 100;
    cfg_period_pct = 10;
    sink_pct = 70;
    run(6000);
    stop_faults();
    cfg_rand_pct   = 0;
    cfg_period_pct = 0;
    cfg_flush();
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_xchk_top test=%s N_PINS=%0d SKEW=%0d seed=%0d", test_name, N_PINS, SKEW, seed);
    model = new(
        N_PINS,
        SKEW,
        to_pins(
            RESET_SAFE_O
        ),
        to_pins(
            RESET_SAFE_OE
        ),
        RESET_MISMATCH_WEIGHT,
        RESET_FAULT_LIMIT,
        RESET_SELFTEST_PERIOD
    );
    for (int i = 0; i < VHIST; i++) begin
      v_o_hist[i]  = rand_pins(50);
      v_oe_hist[i] = rand_pins(50);
    end
    // Random initial state; rst_sys from the first edge.
    scoreboard_reset();
    engine_go = 1'b1;
    do_reset(3);
    run(SKEW + 2);
    case (test_name)
      "random": test_random(100, 1000);
      "latch": test_latch();
      "leak": test_leak();
      "selftest": test_selftest();
      "commit": test_commit();
      "badcfg": test_badcfg();
      "reset": test_reset();
      "backpressure": test_backpressure();
      "sweep": test_sweep();
      default: fail({"unknown test ", test_name});
    endcase
    // Drain: sink ready, no new words, until the record path is empty.
    stop_faults();
    sink_pct   = 100;
    stall_left = 0;
    run(40);
    close_latch_epoch();
    if (test_name == "selftest") begin
      for (int p = 0; p < N_PINS; p++) if (st_pass_pin[p] > 0) n_st_pass_pins++;
      $display("FIGURE top_selftest_pins_detected value=%0d target=%0d", n_st_pass_pins, N_PINS);
      if (n_st_pass_pins != N_PINS) fail("a pin's self-test did not pass");
    end
    $display(
        "FIGURE top_agreement_to_output_cycles value=%0d (1+SKEW) in %0d/%0d changes target=%0d",
        1 + SKEW, n_agree_events - n_agree_late, n_agree_events, 1 + SKEW);
    $display("FIGURE top_disagreeing_pin_safe_next_cycle value=%0d/%0d target=all",
             n_dis_pins - n_dis_not_safe, n_dis_pins);
    $display("FIGURE top_fault_latch_edge_vs_model value=%0d/%0d off target=0", n_latch_offset_bad,
             n_latches);
    $display("FIGURE top_silent_record_losses value=%0d (records %0d, lost-flagged %0d) target=0",
             n_silent_loss, n_rec_seen, n_rec_lost_flag);
    $display(
        "INFO resets=%0d mismatches out=%0d fault=%0d ready=%0d evt=%0d unexpected=%0d lost_wrong=%0d",
        n_resets, n_mismatch_out, n_mismatch_fault, n_mismatch_ready, n_mismatch_evt, n_unexpected,
        n_lost_wrong);
    $display("INFO inject mask mismatches=%0d sweep starts=%0d commanded starts=%0d",
             n_mismatch_inject, model.n_sweep_starts, model.n_cmd_starts);
    if (n_agree_late != 0) fail("an agreeing change missed 1 + SKEW cycles");
    if (n_dis_not_safe != 0) fail("a disagreeing pin not safe after its compare edge");
    if (n_latch_offset_bad != 0) fail("fault latched at another edge than the model's");
    if (errors == 0)
      $display("PASS tb_xchk_top test=%s seed=%0d cycles=%0d", test_name, seed, cycles);
    else $fatal(1, "FAIL tb_xchk_top test=%s seed=%0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
