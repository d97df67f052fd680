// Unit test of vox_scan_stall_guard against a cycle model written from the
// specification's Stall guard section: trip and no-trip bounds over synchronizer
// phases, fast TCK, release only through Test-Logic-Reset, system reset in every
// state, ownership loss around the expiry cycle, cfg_lock, the status outputs
// (guard state, owned level, stall counter with its reload and saturation),
// and the record slots including a record born in the cycle its slot is
// handed over.

module tb_stall_guard;
  `include "vox_scan_defs.vh"

  // Time in ps. clk_sys is 400 MHz with rising edges at 1250 + k * 2500.
  localparam longint CLK_PERIOD_PS = 2500;
  localparam longint CLK_HALF_PS = 1250;
  // f_tck <= f_clk_sys / 4 (specification, Integration requirements).
  localparam longint TCK_MIN_PERIOD_PS = 4 * CLK_PERIOD_PS;
  localparam longint TCK_MAX_PERIOD_PS = 12 * CLK_PERIOD_PS;
  // An Update-IR falling edge comes this long after its rising edge, so the
  // activity pulse has reloaded the counter before the level change lands.
  localparam longint EXTEST_EDGE_MIN_HIGH_PS = 5500;
  localparam int unsigned COUNT_MAX = (1 << STALL_COUNT_WIDTH) - 1;
  localparam int unsigned DEFAULT_THRESHOLD = 800000;
  localparam int TRIP_TARGET_MAX = 4;  // requirement: trip within threshold + 4
  localparam int NO_TRIP_MARGIN = 4;  // requirement: no trip for periods <= threshold - 4
  // Specification, Latency budget: the override lands at S + T with S = e1 + 1
  // or e1 + 2, i.e. T + 2 or T + 3 clk_sys edges after the last rising edge.
  localparam int SPEC_LATENCY_MIN = 2;
  localparam int SPEC_LATENCY_MAX = 3;
  // A toggle that reaches the first synchronizer flop this close before a
  // clk_sys edge violates its setup window; the flop may resolve to the old
  // value, and the new one is then taken one edge later (S = e1 + 2). The
  // testbench models that outcome by moving the toggle just past the edge.
  localparam longint SETUP_WINDOW_PS = 60;
  // Outside the supported ratio (bad input): TCK periods from 0.28 to 3.9
  // clk_sys cycles, where toggles may cancel inside the synchronizer.
  localparam longint ALIAS_MIN_PERIOD_PS = 700;
  localparam longint ALIAS_MAX_PERIOD_PS = 9700;
  localparam int ALIAS_RUNS = 24;
  // Ownership-loss cases: the synchronized owned level falls this many cycles
  // before or after the edge at which the expired count would trip.
  localparam int LOSS_OFFSET_MIN = -2;
  localparam int LOSS_OFFSET_MAX = 2;
  // Random ownership loss is seen by the guard this many cycles before or
  // after the edge at which a stall since the last rising edge would trip.
  localparam int LOSS_WINDOW_BELOW = 3;
  localparam int LOSS_WINDOW_ABOVE = 3;
  localparam int LOSS_BY_EXTEST = 0;
  localparam int LOSS_BY_TMS = 1;
  localparam int LOSS_BY_TRST = 2;
  localparam int LOSS_KINDS = 3;
  localparam int PHASE_BINS = 16;
  localparam int RANDOM_STEPS = 1500;
  localparam int RANDOM_THRESHOLD_MAX = 160;
  localparam int SMALL_RANDOM_THRESHOLD_MAX = 2000;
  localparam longint WATCHDOG_CYCLES = 48_000_000;
  localparam int MAX_FAIL_LINES = 40;

  localparam int READY_ALWAYS = 0;
  localparam int READY_NEVER = 1;
  localparam int READY_RANDOM = 2;
  // Ready only in the cycle at which a record of the wanted type is born,
  // then never: the slot handover case.
  localparam int READY_AT_BIRTH = 3;

  // ------------------------------------------------------------------ DUT
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic tck = 1'b0;
  // TCK-domain flops as they stand after a power-up trst_n.
  logic tck_activity = 1'b0;
  logic instr_extest = 1'b0;
  logic tap_tlr = 1'b1;
  logic [19:0] stall_threshold = STALL_MIN_THRESHOLD;
  logic m_rec_ready = 1'b1;
  wire guard_override;
  wire guard_tripped;
  wire cfg_lock;
  wire [1:0] guard_state;
  wire guard_owned;
  wire [19:0] stall_count;
  wire m_rec_valid;
  wire [31:0] m_rec_data;

  vox_scan_stall_guard u_dut (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .tck_activity   (tck_activity),
      .instr_extest   (instr_extest),
      .tap_tlr        (tap_tlr),
      .stall_threshold(stall_threshold),
      .guard_override (guard_override),
      .guard_tripped  (guard_tripped),
      .cfg_lock       (cfg_lock),
      .guard_state    (guard_state),
      .guard_owned    (guard_owned),
      .stall_count    (stall_count),
      .m_rec_valid    (m_rec_valid),
      .m_rec_ready    (m_rec_ready),
      .m_rec_data     (m_rec_data)
  );

  always #(CLK_HALF_PS) clk_sys = ~clk_sys;

  // ------------------------------------------------------------------ bookkeeping
  int errors = 0;
  int seed = 0;
  longint edges = 0;
  longint last_posedge_ps = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $time, msg);
  endtask

  function automatic string state_name(input logic [1:0] state);
    case (state)
      GUARD_INIT: return "INIT";
      GUARD_IDLE: return "IDLE";
      GUARD_ARMED: return "ARMED";
      default: return "TRIPPED";
    endcase
  endfunction

  function automatic logic [31:0] make_record(input logic [3:0] rec_type, input logic lost,
                                              input logic [19:0] value);
    return {rec_type, lost, 7'd0, value};
  endfunction

  // ------------------------------------------------------------------ reference model
  // Synchronizers: 2 flops each, plus the activity detect flop.
  logic m_act_s1, m_act_s2, m_act_d;
  logic m_ext_s1, m_ext_s2;
  logic m_tlr_s1, m_tlr_s2;
  int unsigned m_count = 0;
  logic m_count_known = 1'b0;
  logic m_expired = 1'b0;
  logic m_expired_known = 1'b0;
  logic [1:0] m_state = GUARD_INIT;
  logic m_override = 1'b0;
  logic m_tripped = 1'b0;
  logic m_prev_rst = 1'b1;
  logic m_valid = 1'b0;  // model state defined (a reset edge seen, synchronizers flushed)
  // Record slots.
  logic m_trip_full = 1'b0;
  logic m_trip_lost = 1'b0;
  logic [19:0] m_trip_cause = '0;
  logic m_rel_full = 1'b0;
  logic m_rel_lost = 1'b0;
  logic m_trip_older = 1'b0;
  logic m_lost_flag = 1'b0;

  // Coverage counters.
  int cov_drops = 0;
  int cov_lost_records = 0;
  int cov_release_older = 0;
  int cov_reset_in_state[4];
  int cov_trip_stall = 0;
  int cov_trip_sysreset = 0;
  int cov_release = 0;
  // ARMED cycles where the expired flag and the loss of ownership meet; the
  // loss wins (specification, Stall guard).
  int cov_loss_at_expiry = 0;
  int cov_loss_at_expiry_random = 0;
  logic in_random_phase = 1'b0;
  // Records pushed into a slot that is handed over in the same cycle.
  int cov_handover_trip = 0;
  int cov_handover_release = 0;
  int unpredictable = 0;
  // The stall counter: counting cycles in each guard state, reloads to 3 by
  // an activity pulse, and cycles held at the saturation value.
  int cov_count_runs_in_state[4];
  int cov_count_reload = 0;
  int cov_count_saturated = 0;

  typedef struct packed {
    logic [1:0]  state;
    logic        override_next;
    logic        tripped;
    logic        push;
    logic        push_trip;
    logic [19:0] cause;
  } decide_t;

  function automatic logic model_owned();
    return m_ext_s2 & ~m_tlr_s2;
  endfunction

  // Next guard state and the record it makes, from the model's flops.
  function automatic decide_t guard_decide(input logic rst);
    decide_t decision;
    logic owned;
    owned = model_owned();
    decision = '0;
    if (rst) begin
      decision.state = GUARD_INIT;
      decision.override_next = owned;
      decision.tripped = 1'b0;
    end else begin
      case (m_state)
        GUARD_INIT: begin
          if (owned) begin
            decision.state = GUARD_TRIPPED;
            decision.push = 1'b1;
            decision.push_trip = 1'b1;
            decision.cause = TRIP_CAUSE_SYSTEM_RESET;
          end else begin
            decision.state = GUARD_IDLE;
          end
        end
        GUARD_IDLE: decision.state = owned ? GUARD_ARMED : GUARD_IDLE;
        GUARD_ARMED: begin
          // Loss of ownership is checked before expiry.
          if (!owned) begin
            decision.state = GUARD_IDLE;
          end else if (m_expired) begin
            decision.state = GUARD_TRIPPED;
            decision.push = 1'b1;
            decision.push_trip = 1'b1;
            decision.cause = TRIP_CAUSE_STALL;
          end else begin
            decision.state = GUARD_ARMED;
          end
        end
        default: begin
          if (m_tlr_s2) begin
            decision.state = GUARD_IDLE;
            decision.push = 1'b1;
            decision.push_trip = 1'b0;
          end else begin
            decision.state = GUARD_TRIPPED;
          end
        end
      endcase
      decision.override_next = (decision.state == GUARD_TRIPPED);
      decision.tripped = (decision.state == GUARD_TRIPPED);
    end
    return decision;
  endfunction

  function automatic logic model_head_is_trip();
    return m_trip_full && (!m_rel_full || m_trip_older);
  endfunction

  function automatic logic model_rec_valid();
    return m_trip_full | m_rel_full;
  endfunction

  function automatic logic [31:0] model_rec_data();
    if (model_head_is_trip()) return make_record(EVT_TRIP, m_trip_lost, m_trip_cause);
    return make_record(EVT_RELEASE, m_rel_lost, 20'd0);
  endfunction

  function automatic logic model_cfg_lock();
    return model_owned() | (m_state != GUARD_IDLE);
  endfunction

  // Reset hold-off for the stimulus: after rst_sys the counter value is not
  // defined by the specification until the first activity pulse, so EXTEST is
  // not raised before a tck rising edge that comes after the release.
  logic   arm_hold = 1'b1;
  logic   hold_released = 1'b0;
  longint release_ps = 0;

  always @(posedge clk_sys) begin
    decide_t decision;
    logic rst;
    logic pulse;
    logic reliable_pulse;
    logic pop;
    logic head_trip;
    logic trip_full_next;
    logic rel_full_next;
    edges++;
    last_posedge_ps = $time;
    if (edges > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL watchdog: %0d clk_sys cycles without finishing", edges);
    end
    rst = rst_sys;
    decision = guard_decide(rst);
    pulse = m_act_s2 ^ m_act_d;
    // A pulse seen right after a reset edge may come from a reset detect flop.
    reliable_pulse = pulse && !m_prev_rst;
    if (!rst && m_valid && m_state == GUARD_ARMED) begin
      if (!m_expired_known) unpredictable++;
      if (m_expired && !model_owned()) begin
        cov_loss_at_expiry++;
        if (in_random_phase) cov_loss_at_expiry_random++;
      end
    end
    if (rst && m_valid) cov_reset_in_state[m_state]++;
    if (!rst && decision.push) begin
      if (decision.push_trip && decision.cause == TRIP_CAUSE_STALL) cov_trip_stall++;
      if (decision.push_trip && decision.cause == TRIP_CAUSE_SYSTEM_RESET) cov_trip_sysreset++;
      if (!decision.push_trip) cov_release++;
    end

    // Stall counter and expired flag. rst_sys loads the counter with the
    // reload value; a pulse reloads it; otherwise it counts up and saturates,
    // in every guard state. The known flags keep the expiry checks to cycles
    // where a pulse has been seen since rst_sys, as before the counter was
    // visible; the counter output itself is compared in every cycle.
    if (rst) begin
      m_count_known = 1'b0;
      m_expired_known = 1'b0;
      m_expired = 1'b0;
    end else begin
      m_expired = (m_count >= stall_threshold) && !pulse;
      m_expired_known = reliable_pulse || m_count_known;
      m_count_known = reliable_pulse || m_count_known;
    end
    if (!rst && m_valid) begin
      if (pulse) cov_count_reload++;
      else if (m_count != COUNT_MAX) cov_count_runs_in_state[m_state]++;
      else cov_count_saturated++;
    end
    if (rst || pulse) m_count = STALL_RELOAD_VALUE;
    else if (m_count != COUNT_MAX) m_count = m_count + 1;

    // Record slots.
    head_trip = model_head_is_trip();
    pop = model_rec_valid() && m_rec_ready;
    trip_full_next = m_trip_full;
    rel_full_next = m_rel_full;
    if (rst) begin
      m_trip_full = 1'b0;
      m_rel_full  = 1'b0;
      m_lost_flag = 1'b0;
    end else begin
      if (pop) begin
        if (head_trip) trip_full_next = 1'b0;
        else rel_full_next = 1'b0;
      end
      if (decision.push && decision.push_trip) begin
        if (trip_full_next) begin
          m_lost_flag = 1'b1;
          cov_drops++;
        end else begin
          if (m_trip_full) cov_handover_trip++;
          trip_full_next = 1'b1;
          m_trip_lost = m_lost_flag;
          if (m_lost_flag) cov_lost_records++;
          m_trip_cause = decision.cause;
          m_lost_flag  = 1'b0;
          m_trip_older = 1'b0;
        end
      end else if (decision.push) begin
        if (rel_full_next) begin
          m_lost_flag = 1'b1;
          cov_drops++;
        end else begin
          if (m_rel_full) cov_handover_release++;
          rel_full_next = 1'b1;
          m_rel_lost = m_lost_flag;
          if (m_lost_flag) cov_lost_records++;
          m_lost_flag  = 1'b0;
          m_trip_older = 1'b1;
        end
      end
      m_trip_full = trip_full_next;
      m_rel_full  = rel_full_next;
      if (m_trip_full && m_rel_full && !m_trip_older) cov_release_older++;
    end

    m_state = decision.state;
    m_override = decision.override_next;
    m_tripped = decision.tripped;
    m_prev_rst = rst;
    if (rst && edges >= 3) m_valid = 1'b1;

    // Synchronizers sample continuously.
    m_act_d  = m_act_s2;
    m_act_s2 = m_act_s1;
    m_act_s1 = tck_activity;
    m_ext_s2 = m_ext_s1;
    m_ext_s1 = instr_extest;
    m_tlr_s2 = m_tlr_s1;
    m_tlr_s1 = tap_tlr;

    if (!rst && arm_hold && !hold_released) begin
      hold_released = 1'b1;
      release_ps = $time;
    end
  end

  // ------------------------------------------------------------------ compare and clk_sys drivers
  int rst_request = 0;
  int ready_mode = READY_ALWAYS;
  logic birth_want_trip = 1'b0;
  int birth_ready_cycles = 0;
  logic dut_override_prev = 1'b0;
  int dut_override_rises = 0;
  longint dut_override_rise_ps = 0;
  logic [31:0] got_records[$];
  longint compared_cycles = 0;

  always @(negedge clk_sys) begin
    decide_t decision;
    if (m_valid) begin
      compared_cycles++;
      if (guard_override !== m_override)
        fail($sformatf(
             "guard_override=%b expected %b (model state %s)",
             guard_override,
             m_override,
             state_name(
                 m_state
             )
             ));
      if (guard_tripped !== m_tripped)
        fail($sformatf(
             "guard_tripped=%b expected %b (model state %s)",
             guard_tripped,
             m_tripped,
             state_name(
                 m_state
             )
             ));
      if (cfg_lock !== model_cfg_lock())
        fail($sformatf(
             "cfg_lock=%b expected %b (model state %s, owned %b)",
             cfg_lock,
             model_cfg_lock(),
             state_name(
                 m_state
             ),
             model_owned()
             ));
      if (guard_state !== m_state)
        fail($sformatf(
             "guard_state=%0d expected %0d (%s)", guard_state, m_state, state_name(m_state)));
      if (guard_owned !== model_owned())
        fail($sformatf(
             "guard_owned=%b expected %b (synchronized extest %b, tlr %b)",
             guard_owned,
             model_owned(),
             m_ext_s2,
             m_tlr_s2
             ));
      if (stall_count !== 20'(m_count))
        fail($sformatf(
             "stall_count=%0d expected %0d (model state %s)",
             stall_count,
             m_count,
             state_name(
                 m_state
             )
             ));
      if (m_rec_valid !== model_rec_valid())
        fail($sformatf("m_rec_valid=%b expected %b", m_rec_valid, model_rec_valid()));
      else if (model_rec_valid() && m_rec_data !== model_rec_data())
        fail($sformatf("m_rec_data=%08h expected %08h", m_rec_data, model_rec_data()));
      if (guard_override === 1'b1 && dut_override_prev !== 1'b1) begin
        dut_override_rises++;
        dut_override_rise_ps = last_posedge_ps;
      end
    end
    dut_override_prev = guard_override;

    if (rst_request > 0) begin
      rst_sys = 1'b1;
      rst_request--;
    end else begin
      rst_sys = 1'b0;
    end
    if (rst_sys) begin
      arm_hold = 1'b1;
      hold_released = 1'b0;
    end

    case (ready_mode)
      READY_ALWAYS: m_rec_ready = 1'b1;
      READY_NEVER: m_rec_ready = 1'b0;
      READY_AT_BIRTH: begin
        // The model's decision for the coming edge says whether a record is
        // born at it.
        decision = guard_decide(rst_sys);
        m_rec_ready = 1'b0;
        if (m_valid && !rst_sys && decision.push && decision.push_trip == birth_want_trip) begin
          m_rec_ready = 1'b1;
          ready_mode  = READY_NEVER;
          birth_ready_cycles++;
        end
      end
      default: m_rec_ready = ($urandom_range(0, 2) != 0);
    endcase
    if (m_rec_valid === 1'b1 && m_rec_ready) got_records.push_back(m_rec_data);
  end

  // ------------------------------------------------------------------ TCK-domain model
  longint last_rise_ps = 0;
  logic   pend_ext_valid = 1'b0;
  logic   pend_ext_value = 1'b0;
  logic   pend_ext_force = 1'b0;
  logic   pend_tlr_valid = 1'b0;
  logic   pend_tlr_value = 1'b0;
  longint rises = 0;

  // Never place a TCK-side change on a clk_sys rising edge: the sampling
  // order would be a simulator race rather than a synchronizer phase.
  function automatic longint off_clk_edge(input longint t);
    if ((t - CLK_HALF_PS) % CLK_PERIOD_PS == 0) return t + 1;
    return t;
  endfunction

  // The delay is computed at run time and is never zero (guarded by the if).
  /* verilator lint_off ZERODLY */
  task automatic wait_until(input longint t);
    if (t > $time) #(t - $time);
  endtask
  /* verilator lint_on ZERODLY */

  function automatic longint rand_period();
    return longint'($urandom_range(int'(TCK_MIN_PERIOD_PS), int'(TCK_MAX_PERIOD_PS)));
  endfunction

  task automatic do_rise(input logic late_toggle);
    tck = 1'b1;
    if (!late_toggle) tck_activity = ~tck_activity;
    if (pend_tlr_valid) begin
      tap_tlr = pend_tlr_value;
      pend_tlr_valid = 1'b0;
    end
    last_rise_ps = $time;
    rises++;
    if (arm_hold && hold_released && $time > release_ps) arm_hold = 1'b0;
  endtask

  task automatic do_fall();
    tck = 1'b0;
    if (tap_tlr) begin
      // The IR latch loads IDCODE on the falling edge in Test-Logic-Reset.
      instr_extest   = 1'b0;
      pend_ext_valid = 1'b0;
    end else if (pend_ext_valid && (!pend_ext_value || !arm_hold || pend_ext_force)) begin
      instr_extest   = pend_ext_value;
      pend_ext_valid = 1'b0;
      pend_ext_force = 1'b0;
    end
  endtask

  // Set before a tck_rise_after: if that rising edge falls inside the setup
  // window of the next clk_sys edge, its toggle resolves one edge late.
  logic late_next_rise = 1'b0;
  int   late_toggles = 0;

  function automatic longint next_clk_edge(input longint t);
    return t - ((t - CLK_HALF_PS) % CLK_PERIOD_PS) + CLK_PERIOD_PS;
  endfunction

  function automatic logic in_setup_window(input longint t);
    return (next_clk_edge(t) - t) <= SETUP_WINDOW_PS;
  endfunction

  // Falling edge (if TCK is high) somewhere in the gap, then the next rising
  // edge gap_ps after the previous one (or at once if that time has passed).
  task automatic tck_rise_after(input longint gap_ps);
    longint t_rise;
    longint t_fall;
    logic   late;
    t_rise = last_rise_ps + gap_ps;
    if (t_rise <= $time + 2) t_rise = $time + 2;
    t_rise = off_clk_edge(t_rise);
    if (tck) begin
      t_fall = last_rise_ps + (gap_ps * longint'($urandom_range(30, 70))) / 100;
      if (pend_ext_valid && t_fall < last_rise_ps + EXTEST_EDGE_MIN_HIGH_PS)
        t_fall = last_rise_ps + EXTEST_EDGE_MIN_HIGH_PS;
      if (t_fall <= $time) t_fall = $time + 1;
      if (t_fall >= t_rise) t_fall = t_rise - 1;
      wait_until(t_fall);
      do_fall();
    end
    wait_until(t_rise);
    late = late_next_rise && in_setup_window(t_rise);
    late_next_rise = 1'b0;
    do_rise(late);
    if (late) begin
      wait_until(next_clk_edge(t_rise) + 1);
      tck_activity = ~tck_activity;
      late_toggles++;
    end
  endtask

  task automatic tck_fall_after(input longint high_ps);
    longint t_fall;
    if (!tck) return;
    t_fall = last_rise_ps + high_ps;
    if (t_fall <= $time) t_fall = $time + 1;
    wait_until(t_fall);
    do_fall();
  endtask

  task automatic tck_run(input int cycles);
    for (int i = 0; i < cycles; i++) tck_rise_after(rand_period());
  endtask

  task automatic wait_cycles(input int cycles);
    wait_until($time + longint'(cycles) * CLK_PERIOD_PS);
  endtask

  // Instruction load through Update-IR: the decode flop changes on a falling edge.
  task automatic load_instr(input logic extest);
    int guard_cycles;
    if (tap_tlr) leave_tlr();
    tck_run($urandom_range(2, 4));
    pend_ext_valid = 1'b1;
    pend_ext_value = extest;
    guard_cycles   = 0;
    while (pend_ext_valid && guard_cycles < 50) begin
      tck_rise_after(rand_period());
      guard_cycles++;
    end
    if (pend_ext_valid) fail("TB: instruction load did not complete");
    tck_run(2);
  endtask

  // Test-Logic-Reset entered by TMS: tap_tlr rises on a rising edge.
  task automatic enter_tlr();
    pend_tlr_valid = 1'b1;
    pend_tlr_value = 1'b1;
    tck_rise_after(rand_period());
    tck_run(1);
  endtask

  task automatic leave_tlr();
    pend_tlr_valid = 1'b1;
    pend_tlr_value = 1'b0;
    tck_rise_after(rand_period());
  endtask

  // trst_n low: tap_tlr set, activity toggle and decode cleared at once,
  // whatever TCK is doing.
  task automatic trst_async();
    trst_at($time + longint'($urandom_range(1, 2499)));
  endtask

  task automatic trst_at(input longint t_event);
    wait_until(off_clk_edge(t_event));
    tap_tlr = 1'b1;
    tck_activity = 1'b0;
    instr_extest = 1'b0;
    pend_ext_valid = 1'b0;
    pend_tlr_valid = 1'b0;
  endtask

  task automatic sys_reset(input int cycles);
    @(posedge clk_sys);
    rst_request = cycles;
    while (rst_request > 0 || rst_sys) @(posedge clk_sys);
  endtask

  task automatic set_threshold(input int unsigned threshold);
    @(negedge clk_sys);
    stall_threshold = threshold[19:0];
  endtask

  task automatic wait_model_state(input logic [1:0] state, input int max_cycles, input string what);
    int waited;
    waited = 0;
    while (m_state != state && waited < max_cycles) begin
      @(negedge clk_sys);
      waited++;
    end
    if (m_state != state)
      fail($sformatf("TB: model did not reach %s (%s)", state_name(state), what));
  endtask

  task automatic arm();
    int guard_cycles;
    load_instr(1'b1);
    guard_cycles = 0;
    while (m_state != GUARD_ARMED && m_state != GUARD_TRIPPED && guard_cycles < 30) begin
      tck_run(1);
      guard_cycles++;
    end
    if (m_state != GUARD_ARMED) fail($sformatf("TB: arm ended in %s", state_name(m_state)));
  endtask

  task automatic disarm_to_idle();
    if (m_state == GUARD_TRIPPED) begin
      enter_tlr();
      tck_run(2);
    end
    if (tap_tlr) leave_tlr();
    load_instr(1'b0);
    tck_run(2);
    wait_model_state(GUARD_IDLE, 20, "disarm");
  endtask

  // ------------------------------------------------------------------ record checks
  task automatic expect_record(input logic [3:0] rec_type, input logic lost,
                               input logic [19:0] value, input string what);
    int waited;
    logic [31:0] expected;
    expected = make_record(rec_type, lost, value);
    waited   = 0;
    while (got_records.size() == 0 && waited < 20) begin
      @(negedge clk_sys);
      waited++;
    end
    if (got_records.size() == 0) begin
      fail($sformatf("%s: no record, expected %08h", what, expected));
    end else begin
      if (got_records[0] !== expected)
        fail($sformatf("%s: record %08h expected %08h", what, got_records[0], expected));
      void'(got_records.pop_front());
    end
  endtask

  task automatic expect_no_record(input string what);
    if (got_records.size() != 0) begin
      fail($sformatf("%s: unexpected record %08h", what, got_records[0]));
      got_records.delete();
    end
  endtask

  // ------------------------------------------------------------------ trip measurement
  int lat_min = 1 << 30;
  int lat_max = -(1 << 30);
  int lat_fall_max = -(1 << 30);
  int trips_measured = 0;
  int late_trips_measured = 0;
  int late_lat_max = -(1 << 30);
  bit phase_seen[2][PHASE_BINS];

  function automatic string rel_threshold(input int offset);
    return $sformatf("threshold%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  function automatic int edges_after(input longint from_ps, input longint to_ps);
    return int'((to_ps - from_ps + CLK_PERIOD_PS - 1) / CLK_PERIOD_PS);
  endfunction

  task automatic stall_and_measure(input logic stop_low, input int phase_ps, input string what);
    stall_and_measure_at(stop_low, phase_ps, 1'b0, what);
  endtask

  // From ARMED with TCK running: last rising edge at the given phase after a
  // clk_sys rising edge, TCK then stopped high or low; measure the trip. With
  // late set and the edge in the setup window, its toggle resolves one edge late.
  task automatic stall_and_measure_at(input logic stop_low, input int phase_ps, input logic late,
                                      input string what);
    int late_before;
    longint t0;
    longint t_fall;
    longint edge_base;
    int rises_before;
    int latency;
    int latency_fall;
    int unsigned threshold;
    threshold = stall_threshold;
    if (m_state != GUARD_ARMED) fail($sformatf("TB: %s started in %s", what, state_name(m_state)));
    t0 = last_rise_ps + TCK_MIN_PERIOD_PS + longint'($urandom_range(0, 8)) * CLK_PERIOD_PS;
    if (t0 < $time + 2) t0 = $time + 2;
    edge_base = t0 - ((t0 - CLK_HALF_PS) % CLK_PERIOD_PS);
    t0 = edge_base + phase_ps;
    if (t0 < last_rise_ps + TCK_MIN_PERIOD_PS || t0 <= $time + 1) t0 = t0 + CLK_PERIOD_PS;
    rises_before = dut_override_rises;
    late_before = late_toggles;
    late_next_rise = late;
    tck_rise_after(t0 - last_rise_ps);
    if (late && late_toggles == late_before)
      fail($sformatf("TB: %s: phase %0d is outside the setup window", what, phase_ps));
    t0 = last_rise_ps;
    t_fall = t0;
    if (stop_low) begin
      tck_fall_after(longint'($urandom_range(1, 6)) * CLK_PERIOD_PS + longint'($urandom_range(
                     0, 2499)));
      t_fall = $time;
    end
    wait_until(t0 + (longint'(threshold) + 30) * CLK_PERIOD_PS);
    phase_seen[stop_low][((t0-CLK_HALF_PS)%CLK_PERIOD_PS)*PHASE_BINS/CLK_PERIOD_PS] = 1'b1;
    if (dut_override_rises == rises_before) begin
      fail($sformatf(
           "%s: T=%0d stop_%s: no trip within T + 30 cycles of the last rising edge",
           what,
           threshold,
           stop_low ? "low" : "high"
           ));
    end else if (dut_override_rises != rises_before + 1) begin
      fail($sformatf("%s: override rose %0d times", what, dut_override_rises - rises_before));
    end else begin
      latency = edges_after(t0, dut_override_rise_ps) - int'(threshold);
      latency_fall = edges_after(t_fall, dut_override_rise_ps) - int'(threshold);
      trips_measured++;
      if (late_toggles != late_before) begin
        late_trips_measured++;
        if (latency > late_lat_max) late_lat_max = latency;
      end
      if (latency < lat_min) lat_min = latency;
      if (latency > lat_max) lat_max = latency;
      if (latency_fall > lat_fall_max) lat_fall_max = latency_fall;
      if (latency > TRIP_TARGET_MAX)
        fail($sformatf(
             "%s: T=%0d stop_%s phase=%0d: trip %0d cycles after T, target max %0d",
             what,
             threshold,
             stop_low ? "low" : "high",
             phase_ps,
             latency,
             TRIP_TARGET_MAX
             ));
      if (latency < SPEC_LATENCY_MIN || latency > SPEC_LATENCY_MAX)
        fail($sformatf(
             "%s: T=%0d phase=%0d: trip at T+%0d, specification budget T+%0d..T+%0d",
             what,
             threshold,
             phase_ps,
             latency,
             SPEC_LATENCY_MIN,
             SPEC_LATENCY_MAX
             ));
    end
    if (guard_override !== 1'b1 || guard_tripped !== 1'b1)
      fail($sformatf(
           "%s: override=%b tripped=%b after the trip", what, guard_override, guard_tripped));
  endtask

  // Hold through resumed TCK and instruction changes, then release.
  task automatic hold_then_release(input logic by_trst, input string what);
    tck_run($urandom_range(3, 10));
    load_instr(1'b0);
    tck_run($urandom_range(1, 4));
    if (guard_override !== 1'b1)
      fail($sformatf("%s: override dropped without Test-Logic-Reset", what));
    load_instr(1'b1);
    tck_run($urandom_range(1, 4));
    if (guard_override !== 1'b1) fail($sformatf("%s: override dropped after EXTEST reload", what));
    if (by_trst) begin
      // TCK stopped: the release must not wait for it.
      wait_cycles($urandom_range(5, 40));
      trst_async();
      wait_cycles(8);
    end else begin
      enter_tlr();
      wait_cycles(8);
    end
    if (guard_override !== 1'b0 || guard_tripped !== 1'b0)
      fail($sformatf("%s: not released 8 cycles after tap_tlr (override=%b)", what, guard_override
           ));
    leave_tlr();
  endtask

  task automatic trip_cycle(input logic stop_low, input int phase_ps, input logic late,
                            input logic by_trst, input string what);
    if (m_state != GUARD_ARMED) arm();
    tck_run($urandom_range(2, 8));
    stall_and_measure_at(stop_low, phase_ps, late, what);
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, {what, " TRIP"});
    hold_then_release(by_trst, what);
    expect_record(EVT_RELEASE, 1'b0, 20'd0, {what, " RELEASE"});
    expect_no_record(what);
  endtask

  // ------------------------------------------------------------------ no-trip checks
  localparam int LATE_NONE = 0;
  localparam int LATE_ALTERNATE = 1;
  localparam int LATE_RANDOM = 2;

  int no_trip_runs = 0;
  int no_trip_min_margin = 1 << 30;  // smallest T - period (cycles) run without a trip
  int no_trip_late_runs = 0;
  int no_trip_tripped = 0;

  task automatic no_trip_note(input longint max_gap_ps, input int rises_before, input string what);
    int margin;
    margin = int'(stall_threshold) - int'(max_gap_ps / CLK_PERIOD_PS);
    if (dut_override_rises != rises_before) begin
      no_trip_tripped++;
      fail($sformatf(
           "%s: tripped with TCK rising edges at most %0d ps apart (T=%0d, T-%0d = %0d ps)",
           what,
           max_gap_ps,
           stall_threshold,
           NO_TRIP_MARGIN,
           (longint'(stall_threshold) - NO_TRIP_MARGIN) * CLK_PERIOD_PS
           ));
    end else begin
      no_trip_runs++;
      if (margin < no_trip_min_margin) no_trip_min_margin = margin;
    end
    if (m_state != GUARD_ARMED) fail($sformatf("%s: model left ARMED", what));
  endtask

  // Rising edges exactly period_ps apart, the first at the given phase after
  // a clk_sys edge. In the setup window the late mode decides which edges the
  // first synchronizer flop takes one edge late: alternating gives the
  // specification's worst case, an early pulse followed by a late one.
  task automatic no_trip_periodic(input longint period_ps, input int periods, input int phase_ps,
                                  input int late_mode, input string what);
    int rises_before;
    int late_before;
    longint t_first;
    longint edge_base;
    rises_before = dut_override_rises;
    late_before = late_toggles;
    t_first = last_rise_ps + TCK_MIN_PERIOD_PS;
    if (t_first < $time + 2) t_first = $time + 2;
    edge_base = t_first - ((t_first - CLK_HALF_PS) % CLK_PERIOD_PS);
    t_first   = edge_base + CLK_PERIOD_PS + phase_ps;
    tck_rise_after(t_first - last_rise_ps);
    for (int i = 0; i < periods; i++) begin
      case (late_mode)
        LATE_ALTERNATE: late_next_rise = i[0];
        LATE_RANDOM: late_next_rise = ($urandom_range(0, 1) != 0);
        default: late_next_rise = 1'b0;
      endcase
      tck_rise_after(period_ps);
    end
    tck_run(2);
    wait_cycles(4);
    if (late_mode != LATE_NONE) begin
      if (late_toggles == late_before)
        fail($sformatf("TB: %s: no edge fell in the setup window", what));
      else no_trip_late_runs++;
    end
    no_trip_note(period_ps, rises_before, what);
  endtask

  task automatic no_trip_spread(input int intervals, input longint low_ps, input string what);
    int rises_before;
    longint limit_ps;
    longint gap_ps;
    rises_before = dut_override_rises;
    limit_ps = (longint'(stall_threshold) - NO_TRIP_MARGIN) * CLK_PERIOD_PS;
    for (int i = 0; i < intervals; i++) begin
      gap_ps = low_ps + longint'($urandom) % (limit_ps - low_ps + 1);
      if (i == 0) gap_ps = limit_ps;
      late_next_rise = ($urandom_range(0, 1) != 0);
      tck_rise_after(gap_ps);
    end
    tck_run(2);
    wait_cycles(4);
    no_trip_note(limit_ps, rises_before, {what, " spread"});
  endtask

  function automatic int phase_in_bin(input int bin, input int bin_count);
    return bin * int'(CLK_PERIOD_PS) / bin_count + 1 +
        $urandom_range(0, int'(CLK_PERIOD_PS) / bin_count - 6);
  endfunction

  function automatic int setup_window_phase();
    return int'(CLK_PERIOD_PS) - $urandom_range(1, int'(SETUP_WINDOW_PS) - 1);
  endfunction

  // Trip and no-trip checks at one threshold: trip_runs stops swept over the
  // phase bins (high and low, release by TMS and by trst_n), setup_runs stops
  // in the setup window with both resolutions, and periods of exactly T - 4
  // at periodic_phases phases plus two setup-window patterns.
  task automatic threshold_suite(input int unsigned threshold, input int trip_runs,
                                 input int setup_runs, input int periodic_runs,
                                 input int periodic_phases, input int spread_intervals,
                                 input string what);
    string  tag;
    longint period_ps;
    period_ps = (longint'(threshold) - NO_TRIP_MARGIN) * CLK_PERIOD_PS;
    disarm_to_idle();
    set_threshold(threshold);
    // Records made on the way to IDLE (a release from an earlier scenario)
    // were compared cycle by cycle against the model; drop them here so that
    // the directed expectations below start from an empty list.
    wait_cycles(4);
    got_records.delete();
    arm();
    for (int run = 0; run < trip_runs; run++) begin
      tag = $sformatf("%s trip %0d", what, run);
      trip_cycle(run[0], phase_in_bin((run / 2) % PHASE_BINS, PHASE_BINS), 1'b0, run[1] ^ run[2],
                 tag);
    end
    for (int run = 0; run < setup_runs; run++) begin
      tag = $sformatf("%s setup-window trip %0d", what, run);
      trip_cycle(run[0], setup_window_phase(), run[1] | (setup_runs < 4), run[2], tag);
    end
    if (periodic_runs > 0) begin
      arm();
      for (int bin = 0; bin < periodic_phases; bin++) begin
        no_trip_periodic(period_ps, periodic_runs, phase_in_bin(bin, periodic_phases), LATE_NONE,
                         $sformatf("%s period T-4 phase bin %0d", what, bin));
      end
      no_trip_periodic(period_ps, 2 * periodic_runs, setup_window_phase(), LATE_ALTERNATE, {
                       what, " period T-4 setup window, alternate late edges"});
      if (periodic_phases > 1)
        no_trip_periodic(period_ps, 2 * periodic_runs, setup_window_phase(), LATE_RANDOM, {
                         what, " period T-4 setup window, random late edges"});
    end
    if (spread_intervals > 0) begin
      arm();
      no_trip_spread(spread_intervals, TCK_MIN_PERIOD_PS, {what, " spread"});
    end
  endtask

  // ------------------------------------------------------------------ system reset
  task automatic reset_scenarios();
    // IDLE: no trip afterwards.
    disarm_to_idle();
    fork
      tck_run(6);
      sys_reset($urandom_range(4, 8));
    join
    wait_cycles(6);
    if (guard_override !== 1'b0) fail("reset in IDLE: override set");
    expect_no_record("reset in IDLE");
    if (m_state != GUARD_IDLE) fail("reset in IDLE: model not IDLE");

    // ARMED, TCK running: override follows the owned level, then TRIP(system reset).
    arm();
    fork
      tck_run(8);
      sys_reset($urandom_range(4, 9));
    join
    wait_cycles(3);
    if (guard_override !== 1'b1) fail("reset in ARMED: override not set after release");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_SYSTEM_RESET, "reset in ARMED");
    hold_then_release(1'b0, "reset in ARMED");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "reset in ARMED release");

    // TRIPPED and still owned: TRIP(system reset) again.
    arm();
    tck_run(3);
    stall_and_measure(1'b0, $urandom_range(1, 2499), "reset in TRIPPED setup");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "reset in TRIPPED setup");
    sys_reset($urandom_range(4, 10));
    wait_cycles(3);
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_SYSTEM_RESET, "reset in TRIPPED (owned)");
    if (guard_override !== 1'b1) fail("reset in TRIPPED (owned): override dropped");

    // TRIPPED, no longer owned (BYPASS loaded, no Test-Logic-Reset): the
    // override follows the owned level down and the guard comes up IDLE.
    load_instr(1'b0);
    tck_run(2);
    if (guard_override !== 1'b1) fail("TRIPPED: override dropped on BYPASS load");
    sys_reset($urandom_range(4, 10));
    wait_cycles(4);
    if (guard_override !== 1'b0) fail("reset in TRIPPED (not owned): override still set");
    expect_no_record("reset in TRIPPED (not owned)");
    if (m_state != GUARD_IDLE) fail("reset in TRIPPED (not owned): model not IDLE");

    // INIT: release for one cycle, then reset again, while owned.
    arm();
    @(posedge clk_sys);
    rst_request = 5;
    while (rst_request > 0) @(posedge clk_sys);
    @(posedge clk_sys);
    rst_request = 4;
    while (rst_request > 0 || rst_sys) @(posedge clk_sys);
    wait_cycles(3);
    if (guard_override !== 1'b1) fail("reset in INIT: override not set");
    got_records.delete();
    hold_then_release(1'b1, "reset in INIT");
    got_records.delete();

    // EXTEST arriving in the middle of a long reset: the override follows it
    // during reset and the guard comes up TRIPPED.
    disarm_to_idle();
    @(posedge clk_sys);
    rst_request = 40;
    pend_ext_valid = 1'b1;
    pend_ext_value = 1'b1;
    pend_ext_force = 1'b1;
    tck_rise_after(TCK_MIN_PERIOD_PS);
    tck_fall_after(EXTEST_EDGE_MIN_HIGH_PS);
    wait_cycles(5);
    if (rst_sys !== 1'b1) fail("TB: reset ended before EXTEST crossed");
    if (guard_override !== 1'b1) fail("EXTEST during reset: override does not follow owned level");
    while (rst_request > 0 || rst_sys) @(posedge clk_sys);
    wait_cycles(3);
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_SYSTEM_RESET, "EXTEST during reset");
    hold_then_release(1'b0, "EXTEST during reset");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "EXTEST during reset release");
  endtask

  // ------------------------------------------------------------------ record slots
  task automatic stall_trip_quick(input string what);
    if (m_state != GUARD_ARMED) arm();
    tck_run(2);
    stall_and_measure($urandom_range(0, 1), $urandom_range(1, 2499), what);
  endtask

  task automatic release_quick();
    enter_tlr();
    wait_cycles(6);
    leave_tlr();
  endtask

  task automatic record_scenarios();
    disarm_to_idle();
    got_records.delete();
    @(posedge clk_sys);
    ready_mode = READY_NEVER;
    stall_trip_quick("slots trip 1");
    release_quick();
    // Both slots full; the next TRIP and RELEASE are dropped.
    stall_trip_quick("slots trip 2 (dropped)");
    release_quick();
    if (cov_drops < 2) fail("slots: second TRIP and RELEASE were not dropped in the model");
    wait_cycles(4);
    @(posedge clk_sys);
    ready_mode = READY_ALWAYS;
    wait_cycles(4);
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "slots first");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "slots second");
    expect_no_record("slots: dropped records came out");
    stall_trip_quick("slots trip after drop");
    expect_record(EVT_TRIP, 1'b1, TRIP_CAUSE_STALL, "slots: record after drops carries lost");
    release_quick();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "slots: lost cleared");

    // RELEASE older than TRIP: take only the TRIP, then trip again.
    @(posedge clk_sys);
    ready_mode = READY_NEVER;
    stall_trip_quick("order trip 1");
    release_quick();
    @(posedge clk_sys);
    ready_mode = READY_ALWAYS;
    @(posedge clk_sys);
    ready_mode = READY_NEVER;
    wait_cycles(2);
    stall_trip_quick("order trip 2");
    wait_cycles(2);
    if (m_rec_valid !== 1'b1 || m_rec_data[31:28] !== EVT_RELEASE)
      fail($sformatf(
           "order: older RELEASE not offered first (valid=%b data=%08h)", m_rec_valid, m_rec_data));
    @(posedge clk_sys);
    ready_mode = READY_ALWAYS;
    wait_cycles(4);
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "order: first popped TRIP");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "order: older RELEASE");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "order: newer TRIP");
    release_quick();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "order: last RELEASE");

    // rst_sys clears both slots and the lost flag.
    @(posedge clk_sys);
    ready_mode = READY_NEVER;
    stall_trip_quick("clear trip 1");
    release_quick();
    stall_trip_quick("clear trip 2 (dropped)");
    disarm_to_idle();
    sys_reset($urandom_range(4, 6));
    wait_cycles(2);
    if (m_rec_valid !== 1'b0) fail("rst_sys did not clear the record slots");
    @(posedge clk_sys);
    ready_mode = READY_ALWAYS;
    wait_cycles(3);
    got_records.delete();
    stall_trip_quick("clear trip after reset");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "rst_sys cleared the lost flag");
    release_quick();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "clear release");
  endtask

  // ------------------------------------------------------------------ slot handover
  // One handshake: ready high for exactly one clk_sys cycle.
  task automatic pop_one();
    @(posedge clk_sys);
    ready_mode = READY_ALWAYS;
    @(posedge clk_sys);
    ready_mode = READY_NEVER;
  endtask

  // Ready only in the cycle at which the next record of the given type is
  // born, so the record offered in that cycle is taken at that edge.
  task automatic ready_at_next_birth(input logic want_trip);
    @(posedge clk_sys);
    birth_want_trip = want_trip;
    ready_mode = READY_AT_BIRTH;
  endtask

  task automatic expect_birth_handshake(input int ready_before, input string what);
    if (birth_ready_cycles != ready_before + 1)
      fail($sformatf("%s: the record was not born while a record was offered", what));
    @(posedge clk_sys);
    ready_mode = READY_NEVER;
  endtask

  // The record offered while the sink holds ready low.
  task automatic expect_head(input logic [3:0] rec_type, input logic lost, input logic [19:0] value,
                             input string what);
    logic [31:0] expected;
    expected = make_record(rec_type, lost, value);
    wait_cycles(2);
    if (m_rec_valid !== 1'b1 || m_rec_data !== expected)
      fail($sformatf(
           "%s: offered valid=%b data=%08h, expected %08h", what, m_rec_valid, m_rec_data, expected
           ));
  endtask

  task automatic sink_never();
    @(posedge clk_sys);
    ready_mode = READY_NEVER;
  endtask

  task automatic sink_always();
    @(posedge clk_sys);
    ready_mode = READY_ALWAYS;
  endtask

  // Specification, Trip and release records: a slot whose record evt_arb
  // takes in a cycle is free for a new record in that same cycle; a record
  // whose own slot stays full is dropped even if the other slot is taken.
  task automatic handover_scenarios();
    int ready_before;
    disarm_to_idle();
    set_threshold(STALL_MIN_THRESHOLD);
    wait_cycles(4);
    got_records.delete();

    // TRIP born as the older TRIP is taken, RELEASE slot occupied.
    sink_never();
    stall_trip_quick("handover trip/occupied: trip 1");
    release_quick();
    ready_before = birth_ready_cycles;
    ready_at_next_birth(1'b1);
    stall_trip_quick("handover trip/occupied: trip 2");
    expect_birth_handshake(ready_before, "handover trip/occupied");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover trip/occupied: TRIP 1 at the birth");
    expect_no_record("handover trip/occupied: one record taken");
    expect_head(EVT_RELEASE, 1'b0, 20'd0, "handover trip/occupied: RELEASE 1 now older");
    sink_always();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover trip/occupied: RELEASE 1");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover trip/occupied: TRIP 2");
    release_quick();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover trip/occupied: RELEASE 2");
    expect_no_record("handover trip/occupied");

    // TRIP born as the only pending TRIP is taken, RELEASE slot empty; a
    // RELEASE dropped before it leaves lost = 1 for it.
    sink_never();
    stall_trip_quick("handover trip/empty: trip 1");
    release_quick();
    pop_one();
    stall_trip_quick("handover trip/empty: trip 2");
    release_quick();
    pop_one();
    ready_before = birth_ready_cycles;
    ready_at_next_birth(1'b1);
    stall_trip_quick("handover trip/empty: trip 3");
    expect_birth_handshake(ready_before, "handover trip/empty");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover trip/empty: TRIP 1");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover trip/empty: RELEASE 1");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover trip/empty: TRIP 2 at the birth");
    expect_no_record("handover trip/empty: dropped RELEASE 2 came out");
    expect_head(EVT_TRIP, 1'b1, TRIP_CAUSE_STALL, "handover trip/empty: TRIP 3 carries lost");
    sink_always();
    expect_record(EVT_TRIP, 1'b1, TRIP_CAUSE_STALL, "handover trip/empty: TRIP 3");
    release_quick();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover trip/empty: lost cleared");
    expect_no_record("handover trip/empty");

    // TRIP born while the older RELEASE is taken: its own slot stays full,
    // so it is dropped.
    sink_never();
    stall_trip_quick("handover trip/other: trip 1");
    release_quick();
    pop_one();
    stall_trip_quick("handover trip/other: trip 2");
    release_quick();
    ready_before = birth_ready_cycles;
    ready_at_next_birth(1'b1);
    stall_trip_quick("handover trip/other: trip 3 (dropped)");
    expect_birth_handshake(ready_before, "handover trip/other");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover trip/other: TRIP 1");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover trip/other: RELEASE 1 at the birth");
    expect_no_record("handover trip/other: one record taken at the birth");
    expect_head(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover trip/other: TRIP 2 still pending");
    sink_always();
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover trip/other: TRIP 2");
    wait_cycles(4);
    expect_no_record("handover trip/other: dropped TRIP 3 came out");
    release_quick();
    expect_record(EVT_RELEASE, 1'b1, 20'd0, "handover trip/other: RELEASE after drops has lost");
    expect_no_record("handover trip/other");

    // RELEASE born as the older RELEASE is taken, TRIP slot occupied.
    sink_never();
    stall_trip_quick("handover release/occupied: trip 1");
    release_quick();
    pop_one();
    stall_trip_quick("handover release/occupied: trip 2");
    ready_before = birth_ready_cycles;
    ready_at_next_birth(1'b0);
    release_quick();
    expect_birth_handshake(ready_before, "handover release/occupied");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover release/occupied: TRIP 1");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover release/occupied: RELEASE 1 at the birth");
    expect_no_record("handover release/occupied: one record taken at the birth");
    expect_head(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover release/occupied: TRIP 2 now older");
    sink_always();
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover release/occupied: TRIP 2");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover release/occupied: RELEASE 2");
    expect_no_record("handover release/occupied");

    // RELEASE born as the only pending RELEASE is taken, TRIP slot empty; a
    // TRIP dropped before it leaves lost = 1 for it.
    sink_never();
    stall_trip_quick("handover release/empty: trip 1");
    release_quick();
    stall_trip_quick("handover release/empty: trip 2 (dropped)");
    pop_one();
    ready_before = birth_ready_cycles;
    ready_at_next_birth(1'b0);
    release_quick();
    expect_birth_handshake(ready_before, "handover release/empty");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover release/empty: TRIP 1");
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover release/empty: RELEASE 1 at the birth");
    expect_no_record("handover release/empty: dropped TRIP 2 came out");
    expect_head(EVT_RELEASE, 1'b1, 20'd0, "handover release/empty: RELEASE 2 carries lost");
    sink_always();
    expect_record(EVT_RELEASE, 1'b1, 20'd0, "handover release/empty: RELEASE 2");
    stall_trip_quick("handover release/empty: trip 3");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover release/empty: lost cleared");
    release_quick();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover release/empty: last RELEASE");
    expect_no_record("handover release/empty");

    // RELEASE born while the older TRIP is taken: dropped.
    sink_never();
    stall_trip_quick("handover release/other: trip 1");
    release_quick();
    stall_trip_quick("handover release/other: trip 2 (dropped)");
    ready_before = birth_ready_cycles;
    ready_at_next_birth(1'b0);
    release_quick();
    expect_birth_handshake(ready_before, "handover release/other");
    expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "handover release/other: TRIP 1 at the birth");
    expect_no_record("handover release/other: one record taken at the birth");
    expect_head(EVT_RELEASE, 1'b0, 20'd0, "handover release/other: RELEASE 1 still pending");
    sink_always();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover release/other: RELEASE 1");
    wait_cycles(4);
    expect_no_record("handover release/other: dropped RELEASE 2 came out");
    stall_trip_quick("handover release/other: trip 3");
    expect_record(EVT_TRIP, 1'b1, TRIP_CAUSE_STALL, "handover release/other: TRIP after drops");
    release_quick();
    expect_record(EVT_RELEASE, 1'b0, 20'd0, "handover release/other: last RELEASE");
    expect_no_record("handover release/other");
  endtask

  // ------------------------------------------------------------------ ownership loss at expiry
  int loss_cases = 0;
  int loss_cases_late = 0;

  function automatic string loss_name(input int kind);
    case (kind)
      LOSS_BY_EXTEST: return "EXTEST falling";
      LOSS_BY_TMS: return "tap_tlr rising by TMS";
      default: return "tap_tlr rising by trst_n";
    endcase
  endfunction

  // Ownership ends: the decode falls on a falling edge with TCK high since
  // the last rising edge, tap_tlr rises on a rising edge (toggling the
  // activity flop), or trst_n sets tap_tlr and clears the others at once.
  task automatic lose_ownership(input int kind, input longint t_change);
    case (kind)
      LOSS_BY_EXTEST: begin
        wait_until(off_clk_edge(t_change));
        pend_ext_valid = 1'b1;
        pend_ext_value = 1'b0;
        do_fall();
      end
      LOSS_BY_TMS: begin
        pend_tlr_valid = 1'b1;
        pend_tlr_value = 1'b1;
        tck_rise_after(t_change - last_rise_ps);
      end
      default: trst_at(t_change);
    endcase
  endtask

  // From ARMED: a last rising edge t0 at a chosen phase (its toggle taken by
  // the first synchronizer flop at e1, or one edge later with late set), then
  // ownership lost so that the synchronized owned level is low at the edge
  // offset cycles from S + T, where the expired count trips (Latency budget).
  // Stall guard: in ARMED loss of ownership is checked before expiry, so the
  // guard trips at S + T only if ownership is lost after that edge.
  task automatic loss_case(input int kind, input int offset, input logic late, input string what);
    localparam int SAMPLES_BEFORE = 3;
    localparam int SAMPLES_AFTER = 4;
    localparam int SAMPLES = SAMPLES_BEFORE + SAMPLES_AFTER + 1;
    longint t0;
    longint edge_base;
    longint trip_edge;
    longint decide_edge;
    longint t_change;
    int phase_ps;
    int late_before;
    int rises_before;
    int at_expiry_before;
    int unsigned threshold;
    logic expect_trip;
    logic expect_override;
    logic expect_lock;
    logic [SAMPLES-1:0] seen_override;
    logic [SAMPLES-1:0] seen_tripped;
    logic [SAMPLES-1:0] seen_lock;
    threshold = stall_threshold;
    if (m_state != GUARD_ARMED) arm();
    tck_run($urandom_range(2, 6));
    if (m_state != GUARD_ARMED) fail($sformatf("TB: %s started in %s", what, state_name(m_state)));
    phase_ps = late ? setup_window_phase() : $urandom_range(1, int'(CLK_PERIOD_PS) - 1);
    t0 = last_rise_ps + TCK_MIN_PERIOD_PS + longint'($urandom_range(0, 4)) * CLK_PERIOD_PS;
    if (t0 < $time + 2) t0 = $time + 2;
    edge_base = t0 - ((t0 - CLK_HALF_PS) % CLK_PERIOD_PS);
    t0 = edge_base + phase_ps;
    if (t0 < last_rise_ps + TCK_MIN_PERIOD_PS || t0 <= $time + 1) t0 = t0 + CLK_PERIOD_PS;
    late_before = late_toggles;
    late_next_rise = late;
    tck_rise_after(t0 - last_rise_ps);
    if (late && late_toggles == late_before)
      fail($sformatf("TB: %s: phase %0d is outside the setup window", what, phase_ps));
    t0 = last_rise_ps;
    // S = e1 + 1, or e1 + 2 when the toggle is taken one edge late; the
    // expired count trips at S + T.
    trip_edge = next_clk_edge(t0) + (longint'(late ? 2 : 1) + longint'(threshold)) * CLK_PERIOD_PS;
    decide_edge = trip_edge + longint'(offset) * CLK_PERIOD_PS;
    // The first synchronizer flop takes the change two edges before the
    // decision sees it; keep the change clear of either edge's setup window.
    t_change = decide_edge - 2 * CLK_PERIOD_PS -
        longint'($urandom_range(int'(SETUP_WINDOW_PS) + 1, int'(CLK_PERIOD_PS - SETUP_WINDOW_PS)));
    expect_trip = (offset > 0);
    rises_before = dut_override_rises;
    at_expiry_before = cov_loss_at_expiry;
    fork
      begin
        for (int j = 0; j < SAMPLES; j++) begin
          wait_until(trip_edge + longint'(j - SAMPLES_BEFORE) * CLK_PERIOD_PS + CLK_HALF_PS);
          seen_override[j] = guard_override;
          seen_tripped[j]  = guard_tripped;
          seen_lock[j]     = cfg_lock;
        end
      end
      lose_ownership(kind, t_change);
    join
    for (int j = 0; j < SAMPLES; j++) begin
      // Edge j - SAMPLES_BEFORE cycles from S + T.
      if (!expect_trip) expect_override = 1'b0;
      else if (kind == LOSS_BY_EXTEST) expect_override = (j >= SAMPLES_BEFORE);
      else expect_override = (j >= SAMPLES_BEFORE) && (j < SAMPLES_BEFORE + offset);
      // cfg_lock = owned or state != IDLE: low once the guard is IDLE with
      // the pins no longer owned.
      if (expect_trip && kind == LOSS_BY_EXTEST) expect_lock = 1'b1;
      else expect_lock = (j < SAMPLES_BEFORE + offset);
      if (seen_override[j] !== expect_override || seen_tripped[j] !== expect_override)
        fail($sformatf(
             "%s: at S+T%s%0d override=%b tripped=%b, expected %b",
             what,
             j < SAMPLES_BEFORE ? "-" : "+",
             j < SAMPLES_BEFORE ? SAMPLES_BEFORE - j : j - SAMPLES_BEFORE,
             seen_override[j],
             seen_tripped[j],
             expect_override
             ));
      if (seen_lock[j] !== expect_lock)
        fail($sformatf(
             "%s: at S+T%s%0d cfg_lock=%b, expected %b",
             what,
             j < SAMPLES_BEFORE ? "-" : "+",
             j < SAMPLES_BEFORE ? SAMPLES_BEFORE - j : j - SAMPLES_BEFORE,
             seen_lock[j],
             expect_lock
             ));
    end
    if ((offset == 0) != (cov_loss_at_expiry != at_expiry_before))
      fail($sformatf(
           "TB: %s: the model saw the loss and the expiry together %0d times",
           what,
           cov_loss_at_expiry - at_expiry_before
           ));
    wait_cycles(6);
    if (!expect_trip) begin
      if (dut_override_rises != rises_before)
        fail($sformatf("%s: tripped although ownership was lost in or before the trip cycle", what
             ));
      expect_no_record(what);
    end else begin
      if (dut_override_rises != rises_before + 1)
        fail($sformatf("%s: override rose %0d times", what, dut_override_rises - rises_before));
      else if (dut_override_rise_ps != trip_edge)
        fail($sformatf("%s: trip %0d ps from S + T", what, dut_override_rise_ps - trip_edge));
      expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, {what, " TRIP"});
      if (kind == LOSS_BY_EXTEST) begin
        // Only Test-Logic-Reset releases.
        if (guard_override !== 1'b1) fail($sformatf("%s: released without Test-Logic-Reset", what));
        enter_tlr();
        wait_cycles(6);
      end
      expect_record(EVT_RELEASE, 1'b0, 20'd0, {what, " RELEASE"});
    end
    if (tap_tlr) leave_tlr();
    expect_no_record(what);
    loss_cases++;
    if (late) loss_cases_late++;
  endtask

  task automatic loss_scenarios();
    int unsigned threshold;
    logic late;
    disarm_to_idle();
    set_threshold(STALL_MIN_THRESHOLD);
    wait_cycles(4);
    got_records.delete();
    for (int pass = 0; pass < 3; pass++) begin
      if (pass == 2) begin
        threshold = $urandom_range(int'(STALL_MIN_THRESHOLD) + 1, RANDOM_THRESHOLD_MAX);
        disarm_to_idle();
        set_threshold(threshold);
      end
      for (int kind = 0; kind < LOSS_KINDS; kind++) begin
        for (int offset = LOSS_OFFSET_MIN; offset <= LOSS_OFFSET_MAX; offset++) begin
          late = (pass == 1) || (pass == 2 && $urandom_range(0, 1) != 0);
          loss_case(kind, offset, late, $sformatf(
                    "loss T=%0d %s at S+T%s%0d%s",
                    stall_threshold,
                    loss_name(
                        kind
                    ),
                    offset < 0 ? "-" : "+",
                    offset < 0 ? -offset : offset,
                    late ? " (late toggle)" : ""
                    ));
        end
      end
    end
  endtask

  // ------------------------------------------------------------------ bad input: fast TCK
  // Outside f_tck <= f_clk_sys / 4 toggles may cancel inside the synchronizer,
  // which can only make the guard trip earlier (Latency budget, Aliasing): a
  // trip while TCK runs is allowed, but once TCK stops the trip still comes
  // within T + 4 cycles of the last rising edge. The cycle model is compared
  // throughout, as its synchronizer samples the same toggle.
  int alias_trips_running = 0;
  int alias_stops_measured = 0;
  int alias_lat_max = -(1 << 30);

  task automatic alias_scenarios();
    longint period_ps;
    longint t0;
    int rises_before;
    int latency;
    int burst;
    logic stop_low;
    disarm_to_idle();
    set_threshold(STALL_MIN_THRESHOLD);
    for (int run = 0; run < ALIAS_RUNS; run++) begin
      if (m_state != GUARD_ARMED) arm();
      period_ps = longint'($urandom_range(int'(ALIAS_MIN_PERIOD_PS), int'(ALIAS_MAX_PERIOD_PS)));
      burst = $urandom_range(8, 300);
      if (run % 4 == 3) begin
        // Two toggles in every clk_sys period cancel: no activity pulse at
        // all while TCK runs, so the guard trips with TCK running.
        period_ps = CLK_PERIOD_PS / 2;
        burst = 2 * (int'(stall_threshold) + 20);
      end
      stop_low = run[0];
      rises_before = dut_override_rises;
      for (int i = 0; i < burst; i++) tck_rise_after(period_ps);
      t0 = last_rise_ps;
      if (stop_low) tck_fall_after(period_ps / 2);
      wait_until(t0 + (longint'(stall_threshold) + 30) * CLK_PERIOD_PS);
      if (dut_override_rises == rises_before) begin
        fail($sformatf("fast TCK (%0d ps) stopped: no trip within T + 30 cycles", period_ps));
      end else if (dut_override_rise_ps <= t0) begin
        alias_trips_running++;
      end else begin
        latency = edges_after(t0, dut_override_rise_ps) - int'(stall_threshold);
        alias_stops_measured++;
        if (latency > alias_lat_max) alias_lat_max = latency;
        if (latency > TRIP_TARGET_MAX)
          fail($sformatf(
               "fast TCK (%0d ps) stopped %s: trip at T+%0d, target T+%0d",
               period_ps,
               stop_low ? "low" : "high",
               latency,
               TRIP_TARGET_MAX
               ));
      end
      expect_record(EVT_TRIP, 1'b0, TRIP_CAUSE_STALL, "fast TCK trip");
      if (guard_override !== 1'b1) fail("fast TCK: override not set after the trip");
      enter_tlr();
      wait_cycles(8);
      expect_record(EVT_RELEASE, 1'b0, 20'd0, "fast TCK release");
      leave_tlr();
    end
    expect_no_record("fast TCK");
  endtask

  // ------------------------------------------------------------------ counter saturation
  // TCK stopped in IDLE for longer than the counter's range: the counter,
  // which runs in every state, stops at 2^20 - 1 and holds there without
  // wrapping (the cycle compare checks the value every cycle); the guard
  // stays IDLE and makes no record; the next rising edge reloads it.
  localparam int SATURATION_HOLD_CYCLES = 64;

  task automatic saturation_scenario();
    int saturated_before;
    disarm_to_idle();
    wait_cycles(4);
    got_records.delete();
    saturated_before = cov_count_saturated;
    if (tck) tck_fall_after(rand_period() / 2);
    wait_until(last_rise_ps + (longint'(COUNT_MAX) + SATURATION_HOLD_CYCLES) * CLK_PERIOD_PS);
    if (stall_count !== 20'(COUNT_MAX))
      fail($sformatf("saturation: stall_count=%0d after TCK stopped past the range", stall_count));
    if (cov_count_saturated - saturated_before < SATURATION_HOLD_CYCLES / 2)
      fail($sformatf(
           "saturation: only %0d cycles at the saturation value",
           cov_count_saturated - saturated_before
           ));
    if (m_state != GUARD_IDLE || guard_override !== 1'b0)
      fail("saturation: guard left IDLE with the pins not owned");
    expect_no_record("saturation in IDLE");
    tck_run(2);
    wait_cycles(4);
    if (stall_count === 20'(COUNT_MAX))
      fail("saturation: a rising edge did not reload the counter");
  endtask

  // ------------------------------------------------------------------ random operation
  task automatic random_operation(input int steps);
    int action;
    int loss_kind;
    int loss_offset;
    longint t_loss;
    in_random_phase = 1'b1;
    for (int step = 0; step < steps; step++) begin
      action = $urandom_range(0, 19);
      if (step % 100 == 0) begin
        @(posedge clk_sys);
        ready_mode = $urandom_range(0, 2);
      end
      case (action)
        0, 1, 2, 3: tck_run($urandom_range(1, 12));
        4, 5: load_instr($urandom_range(0, 2) != 0);
        6: enter_tlr();
        7: if (tap_tlr) leave_tlr();
        8: trst_async();
        9, 10, 11: begin
          // Stop TCK high or low for a gap short of or past the threshold.
          if ($urandom_range(0, 1) != 0) tck_fall_after(rand_period() / 2);
          if ($urandom_range(0, 1) != 0)
            wait_until(last_rise_ps + longint'($urandom_range(4, int'(stall_threshold)
                       )) * CLK_PERIOD_PS);
          else
            wait_until(last_rise_ps + (longint'(stall_threshold) + longint'($urandom_range(0, 40
                       ))) * CLK_PERIOD_PS + longint'($urandom_range(0, 2499)));
        end
        12: begin
          fork
            tck_run($urandom_range(0, 6));
            sys_reset($urandom_range(4, 12));
          join
        end
        13: begin
          if (m_state == GUARD_IDLE && !model_owned() && !instr_extest)
            set_threshold($urandom_range(int'(STALL_MIN_THRESHOLD), RANDOM_THRESHOLD_MAX));
        end
        14: begin
          // A burst at the threshold - 4 bound.
          for (int i = 0; i < 3; i++) begin
            tck_rise_after((longint'(stall_threshold) - NO_TRIP_MARGIN) * CLK_PERIOD_PS);
          end
        end
        15, 16: begin
          // Ownership lost around the edge at which a stall since the last
          // rising edge would trip (S + T with S = e1 + 1), with TCK stopped
          // since: the model decides expiry against the loss.
          if (m_state == GUARD_IDLE) begin
            load_instr(1'b1);
            tck_run(2);
          end
          loss_offset = $urandom_range(0, LOSS_WINDOW_BELOW + LOSS_WINDOW_ABOVE) -
              LOSS_WINDOW_BELOW;
          t_loss = next_clk_edge(last_rise_ps) +
              (longint'(stall_threshold) - 1 + longint'(loss_offset)) * CLK_PERIOD_PS -
              longint'($urandom_range(1, int'(CLK_PERIOD_PS) - 1));
          if (t_loss <= $time + 1) t_loss = $time + 2;
          loss_kind = $urandom_range(0, LOSS_KINDS - 1);
          if (loss_kind == LOSS_BY_EXTEST && !(tck && instr_extest && !tap_tlr))
            loss_kind = LOSS_BY_TRST;
          if (loss_kind == LOSS_BY_TMS && tap_tlr) loss_kind = LOSS_BY_TRST;
          lose_ownership(loss_kind, t_loss);
        end
        default: tck_run($urandom_range(1, 3));
      endcase
      if (ready_mode == READY_NEVER && $urandom_range(0, 3) == 0) begin
        @(posedge clk_sys);
        ready_mode = READY_RANDOM;
      end
    end
    in_random_phase = 1'b0;
    @(posedge clk_sys);
    ready_mode = READY_ALWAYS;
    wait_cycles(8);
    got_records.delete();
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    int unsigned random_threshold;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    for (int state = 0; state < 4; state++) begin
      cov_reset_in_state[state] = 0;
      cov_count_runs_in_state[state] = 0;
    end
    // Power-up: rst_sys from time 0 for a random 4 to 10 cycles.
    rst_request = $urandom_range(3, 9);
    wait (edges > 12);
    got_records.delete();
    if (m_state != GUARD_IDLE) fail("after power-up reset the guard is not IDLE");

    // Arm and disarm with TCK running; no trip at a fast TCK.
    arm();
    tck_run(40);
    if (guard_override !== 1'b0) fail("tripped with TCK running");
    if (cfg_lock !== 1'b1) fail("cfg_lock low while ARMED");
    load_instr(1'b0);
    wait_cycles(4);
    if (cfg_lock !== 1'b0) fail("cfg_lock high in IDLE");
    expect_no_record("arm and disarm");

    // Threshold 64: phases swept, stop high and low, release by TMS and trst_n.
    threshold_suite(64, 2 * PHASE_BINS * 2, 8, 6, PHASE_BINS, 60, "T=64");
    // Two random thresholds in a short range and one anywhere in range.
    random_threshold = $urandom_range(int'(STALL_MIN_THRESHOLD) + 1, SMALL_RANDOM_THRESHOLD_MAX);
    threshold_suite(random_threshold, 8, 4, 4, 4, 20, $sformatf("T=%0d", random_threshold));
    random_threshold = $urandom_range(int'(STALL_MIN_THRESHOLD) + 1, SMALL_RANDOM_THRESHOLD_MAX);
    threshold_suite(random_threshold, 8, 4, 4, 4, 20, $sformatf("T=%0d", random_threshold));
    random_threshold = $urandom_range(int'(STALL_MIN_THRESHOLD), COUNT_MAX);
    threshold_suite(random_threshold, 1, 1, 1, 1, 0, $sformatf("T=%0d", random_threshold));

    reset_scenarios();
    record_scenarios();
    handover_scenarios();
    loss_scenarios();
    alias_scenarios();
    saturation_scenario();

    disarm_to_idle();
    set_threshold($urandom_range(int'(STALL_MIN_THRESHOLD), RANDOM_THRESHOLD_MAX));
    random_operation(RANDOM_STEPS);

    // The default threshold: one stop high and one stop low, and rising edges
    // exactly T - 4 cycles apart. Then the top of the range.
    threshold_suite(DEFAULT_THRESHOLD, 2, 2, 1, 1, 0, "T=800000");
    threshold_suite(COUNT_MAX, 1, 0, 0, 0, 0, "T=max");

    disarm_to_idle();
    wait_cycles(10);

    if (trips_measured > 0)
      $display(
          "FIGURE trip_latency_cycles min=%s max=%s target_max=%s",
          rel_threshold(
              lat_min
          ),
          rel_threshold(
              lat_max
          ),
          rel_threshold(
              TRIP_TARGET_MAX
          )
      );
    else
      $display(
          "FIGURE trip_latency_cycles min=missed max=missed target_max=%s",
          rel_threshold(
              TRIP_TARGET_MAX
          )
      );
    // A period counts only if no run at it tripped; every run is at T - 4.
    if (no_trip_runs > 0 && no_trip_tripped == 0)
      $display("FIGURE no_trip_period_cycles value=%s", rel_threshold(-no_trip_min_margin));
    else $display("FIGURE no_trip_period_cycles value=missed");
    $display(
        "NOTE setup_window_trips=%0d late_latency_max=%s no_trip_runs=%0d late_no_trip_runs=%0d",
        late_trips_measured, rel_threshold(late_lat_max), no_trip_runs, no_trip_late_runs);
    $display("NOTE fast_tck: trips_while_running=%0d stops_measured=%0d latency_max=%s",
             alias_trips_running, alias_stops_measured, rel_threshold(alias_lat_max));
    $display(
        "NOTE trips_measured=%0d stop_low_latency_from_falling_edge_max=%0d compared_cycles=%0d",
        trips_measured, lat_fall_max, compared_cycles);
    $display("NOTE model: trip_stall=%0d trip_sysreset=%0d release=%0d drops=%0d release_older=%0d",
             cov_trip_stall, cov_trip_sysreset, cov_release, cov_drops, cov_release_older);
    $display(
        "NOTE loss_cases=%0d late=%0d loss_at_expiry=%0d random=%0d handover trip=%0d release=%0d",
        loss_cases, loss_cases_late, cov_loss_at_expiry, cov_loss_at_expiry_random,
        cov_handover_trip, cov_handover_release);
    $display("NOTE resets in INIT=%0d IDLE=%0d ARMED=%0d TRIPPED=%0d", cov_reset_in_state[0],
             cov_reset_in_state[1], cov_reset_in_state[2], cov_reset_in_state[3]);
    $display("NOTE stall counter counting cycles: INIT=%0d IDLE=%0d ARMED=%0d TRIPPED=%0d",
             cov_count_runs_in_state[0], cov_count_runs_in_state[1], cov_count_runs_in_state[2],
             cov_count_runs_in_state[3]);
    $display("NOTE stall counter reloads=%0d cycles saturated=%0d", cov_count_reload,
             cov_count_saturated);
    if (trips_measured == 0) fail("no trip latency measured");
    if (lat_max > TRIP_TARGET_MAX)
      fail($sformatf("trip latency max T+%0d exceeds target T+%0d", lat_max, TRIP_TARGET_MAX));
    if (lat_min < SPEC_LATENCY_MIN)
      fail($sformatf(
           "trip latency min T+%0d before the earliest bound T+%0d", lat_min, SPEC_LATENCY_MIN));
    if (no_trip_runs == 0 || no_trip_tripped != 0 || no_trip_min_margin > NO_TRIP_MARGIN)
      fail($sformatf("no-trip target T-%0d not reached (%0d runs)", NO_TRIP_MARGIN, no_trip_runs));
    if (late_trips_measured == 0) fail("no trip measured with a setup-window toggle");
    if (no_trip_late_runs == 0) fail("no no-trip run with setup-window toggles");
    if (alias_stops_measured == 0) fail("no fast-TCK stop measured");
    if (alias_trips_running == 0) fail("no trip with a fast TCK still running");
    for (int stop = 0; stop < 2; stop++) begin
      for (int bin = 0; bin < PHASE_BINS; bin++) begin
        if (!phase_seen[stop][bin])
          fail($sformatf("phase bin %0d not covered with TCK stopped %s", bin, stop ? "low" : "high"
               ));
      end
    end
    for (int state = 0; state < 4; state++) begin
      if (cov_reset_in_state[state] == 0)
        fail($sformatf("rst_sys never asserted in %s", state_name(state[1:0])));
    end
    for (int state = 0; state < 4; state++) begin
      if (cov_count_runs_in_state[state] == 0)
        fail($sformatf("stall counter never counted in %s", state_name(state[1:0])));
    end
    if (cov_count_reload == 0) fail("stall counter reload not covered");
    if (cov_count_saturated == 0) fail("stall counter saturation not covered");
    if (cov_drops == 0) fail("no record drop covered");
    if (cov_lost_records == 0) fail("no record with lost = 1 covered");
    if (cov_release_older == 0) fail("RELEASE older than TRIP not covered");
    if (cov_trip_sysreset == 0) fail("TRIP(system reset) not covered");
    if (unpredictable != 0)
      fail($sformatf(
           "TB: %0d ARMED cycles with a counter the model could not predict", unpredictable));
    if (cov_loss_at_expiry == 0) fail("ownership loss in the expiry cycle not covered");
    if (cov_loss_at_expiry_random == 0)
      fail("ownership loss in the expiry cycle not covered by the random phase");
    if (cov_handover_trip == 0) fail("TRIP born in the cycle its slot is handed over not covered");
    if (cov_handover_release == 0)
      fail("RELEASE born in the cycle its slot is handed over not covered");
    if (errors == 0) begin
      $display("PASS tb_stall_guard seed=%0d cycles=%0d", seed, edges);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_stall_guard seed=%0d: %0d errors", seed, errors);
    end
  end

endmodule
