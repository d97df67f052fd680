// Proof harness for vox_scan_stall_guard: where the override may come from,
// release only through the synchronized Test-Logic-Reset level, the trip and
// no-trip bounds at a constant threshold, and the invariants that tie the
// stall counter, the expired flag and the FSM to the time since the last
// activity, so that k-induction closes at a depth independent of the
// threshold. One model step per clk_sys edge; tck_activity, instr_extest and
// tap_tlr are free inputs sampled by it.

module vox_scan_stall_guard_props #(
    // Which bound the task proves: the trip bound, or no trip with activity
    // changes at most NO_TRIP_GAP cycles apart (0: no such assumption).
    parameter int          NO_TRIP_GAP   = 0,
    // Without a gap assumption: prove the local no-trip form instead of the
    // trip bound (two tasks, each proof smaller).
    parameter bit          LOCAL_NO_TRIP = 1'b0,
    parameter logic [19:0] THRESHOLD_MIN = 20'd8,
    parameter logic [19:0] THRESHOLD_MAX = 20'd12,
    // Width of the run counters: one bit wider than the stall counter, so
    // that every bound up to the largest threshold + 4 is below their
    // saturation; a small-threshold task may use fewer bits.
    parameter int          RUN_WIDTH     = 21,
    // Assert the invariants below (needed by k-induction; abc pdr finds its
    // own, and a task without them proves the properties alone).
    parameter bit          INVARIANTS    = 1'b1
) (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        tck_activity,
    input logic        instr_extest,
    input logic        tap_tlr,
    input logic [19:0] stall_threshold,
    input logic        guard_override,
    input logic        guard_tripped,
    // internal
    input logic        owned,
    input logic        tlr_sync,
    input logic [ 1:0] state_reg,
    input logic        activity_sync,
    input logic        activity_prev_reg,
    input logic [19:0] stall_count_reg,
    input logic        expired_reg,
    // first flop of the activity synchronizer
    input logic        activity_stage1
);

  // Guard state codes as the specification's STATUS field numbers them.
  localparam logic [1:0] G_INIT = 2'd0;
  localparam logic [1:0] G_IDLE = 2'd1;
  localparam logic [1:0] G_ARMED = 2'd2;
  localparam logic [1:0] G_TRIPPED = 2'd3;
  // Requirement: the override within threshold + 4 cycles of the last
  // activity; the specification's budget lands it at threshold + 2.
  localparam int TRIP_BOUND = 4;
  localparam int TRIP_BUDGET = 2;
  // The specification's no-trip margin: restarts at most threshold - 2
  // cycles apart never trip; short_gap_run must span a threshold and the
  // pipeline for the counter to have forgotten any longer gap.
  localparam int NO_TRIP_MARGIN = 2;
  localparam int SHORT_GAP_WINDOW_EXTRA = 4;
  localparam logic [RUN_WIDTH-1:0] RUN_MAX = '1;
  localparam logic [RUN_WIDTH-1:0] COUNT_MAX = RUN_WIDTH'(20'hF_FFFF);
  // The counter restarts at 3 (STALL_RELOAD_VALUE): an activity change
  // sampled at one edge reloads it two edges later, when since_restart is 3.
  localparam logic [RUN_WIDTH-1:0] RELOAD_AGE = RUN_WIDTH'(3);

  localparam logic [2:0] RST_MIN_CYCLES = 3'd4;
  // Edges after which the synchronizer and pulse flops hold sampled inputs
  // only, not their power-up contents.
  localparam logic [2:0] FLUSH_EDGES = 3'd3;

  // ------------------------------------------------------------ bookkeeping
  logic                 past_valid = 1'b0;
  // Edges since power-up, saturating at the minimum rst_sys hold.
  logic [          2:0] power_up_edges = 3'd0;
  // Two edges seen: a value sampled one edge back is itself a loaded flop.
  logic                 past_valid_2 = 1'b0;
  logic                 past_rst;
  logic                 past_owned;
  logic                 past_override;
  logic                 past_tlr_sync;
  logic [          1:0] past_state;
  logic [         19:0] past_threshold;
  // Activity at the synchronizer input: a change of tck_activity between two
  // clk_sys samples. activity_prev, activity_prev_2 and activity_prev_3 are
  // the samples one, two and three edges back. since_change counts edges
  // since the last step with a change (1 on the edge after it); the count
  // starts as if a change had just been seen, which the free power-up
  // synchronizer contents allow.
  logic                 activity_prev;
  logic                 activity_prev_2;
  logic                 activity_prev_3;
  logic [RUN_WIDTH-1:0] since_change = '0;
  // Edges since the stall counter's last restart as the inputs show it.
  // rst_sys restarts the counter as a change seen two edges earlier would,
  // so it counts as one. Starts like since_change.
  logic [RUN_WIDTH-1:0] since_restart = '0;
  // A restart after the power-up contents have left the pipeline: from then
  // on the stall counter equals since_restart (from 3 on).
  logic                 restarted = 1'b0;
  // Consecutive edges at which the last restart was at most threshold - 2
  // edges back: the local form of the no-trip bound, as a bound checker can
  // state it without an assumption on the whole run.
  logic [RUN_WIDTH-1:0] short_gap_run = '0;
  // Consecutive steps with the pins test-owned at the synchronizer inputs.
  logic [RUN_WIDTH-1:0] owned_run = '0;

  wire                  activity_change = (tck_activity != activity_prev);
  wire                  owned_input = instr_extest && !tap_tlr;
  wire                  flushed = (power_up_edges >= FLUSH_EDGES);
  wire  [RUN_WIDTH-1:0] threshold = RUN_WIDTH'(stall_threshold);
  // since_restart as the 20-bit stall counter shows it.
  wire  [RUN_WIDTH-1:0] restart_age = (since_restart > COUNT_MAX) ? COUNT_MAX : since_restart;
  wire  [RUN_WIDTH-1:0] count = RUN_WIDTH'(stall_count_reg);

  always @(posedge clk_sys) begin
    past_valid   <= 1'b1;
    past_valid_2 <= past_valid;
    if (power_up_edges != RST_MIN_CYCLES) power_up_edges <= power_up_edges + 3'd1;
    past_rst        <= rst_sys;
    past_owned      <= owned;
    past_override   <= guard_override;
    past_tlr_sync   <= tlr_sync;
    past_state      <= state_reg;
    past_threshold  <= stall_threshold;
    activity_prev   <= tck_activity;
    activity_prev_2 <= activity_prev;
    activity_prev_3 <= activity_prev_2;
    if (activity_change) since_change <= RUN_WIDTH'(1);
    else if (since_change != RUN_MAX) since_change <= since_change + RUN_WIDTH'(1);
    if (activity_change) since_restart <= RUN_WIDTH'(1);
    else if (rst_sys && since_restart >= RUN_WIDTH'(2)) since_restart <= RELOAD_AGE;
    else if (since_restart != RUN_MAX) since_restart <= since_restart + RUN_WIDTH'(1);
    if ((activity_change && power_up_edges != 3'd0) || (rst_sys && power_up_edges >= 3'd2))
      restarted <= 1'b1;
    if (!(since_restart <= threshold - RUN_WIDTH'(NO_TRIP_MARGIN))) short_gap_run <= '0;
    else if (short_gap_run != RUN_MAX) short_gap_run <= short_gap_run + RUN_WIDTH'(1);
    if (!owned_input) owned_run <= '0;
    else if (owned_run != RUN_MAX) owned_run <= owned_run + RUN_WIDTH'(1);
  end

  // ------------------------------------------------------------ environment
  // A constant threshold; the active threshold changes only in a COMMIT,
  // which the guard's lock keeps out of an EXTEST session.
  always_comb begin
    m_threshold_range :
    assume (stall_threshold >= THRESHOLD_MIN && stall_threshold <= THRESHOLD_MAX);
    m_threshold_constant : assume (!past_valid || stall_threshold == past_threshold);
    // The no-trip bound counts from power-up: the specification requires
    // rst_sys at power-up, held for at least four cycles, which flushes the
    // synchronizers' power-up contents.
    m_reset_at_power_up : assume (power_up_edges == RST_MIN_CYCLES || rst_sys || NO_TRIP_GAP == 0);
    if (NO_TRIP_GAP != 0) begin
      m_activity_gap : assume (!past_valid || since_restart <= threshold - RUN_WIDTH'(NO_TRIP_GAP));
    end
  end

  // ------------------------------------------------------------ properties
  always_comb begin
    // The override is the TRIPPED state, or under rst_sys the owned level.
    a_override_source :
    assert (!past_valid || guard_override == (past_rst ? past_owned : state_reg == G_TRIPPED));
    a_tripped_is_state :
    assert (!past_valid || past_rst || guard_tripped == (state_reg == G_TRIPPED));
    // TRIPPED is left only when the synchronized Test-Logic-Reset level is
    // seen (or through rst_sys).
    a_tripped_left_only_by_tlr :
    assert (!(past_valid && !past_rst && past_state == G_TRIPPED && !past_tlr_sync) ||
            state_reg == G_TRIPPED);
    // The override falls through Test-Logic-Reset, or leaving rst_sys with
    // the pins no longer owned.
    a_override_falls_only_by_tlr :
    assert (!(past_valid_2 && !past_rst && past_override && !guard_override) || past_tlr_sync ||
            past_state == G_INIT);
    if (NO_TRIP_GAP == 0 && !LOCAL_NO_TRIP) begin
      // Trip bound: owned and no activity change for threshold + 4 cycles.
      a_trip_bound :
      assert (!(since_change >= threshold + RUN_WIDTH'(TRIP_BOUND) &&
                owned_run >= threshold + RUN_WIDTH'(TRIP_BOUND)) || guard_override);
      a_trip_budget :
      assert (!(since_change >= threshold + RUN_WIDTH'(TRIP_BUDGET) &&
                owned_run >= threshold + RUN_WIDTH'(TRIP_BUDGET)) || guard_override);
    end else if (NO_TRIP_GAP == 0) begin
      a_no_trip_after_short_gaps :
      assert (!(past_valid && !past_rst && past_state == G_ARMED && state_reg == G_TRIPPED) ||
              short_gap_run < threshold + RUN_WIDTH'(SHORT_GAP_WINDOW_EXTRA));
    end else begin
      // No stall trip: the override rises only through rst_sys or INIT.
      a_no_stall_trip :
      assert (!(past_valid && !past_rst && past_state == G_ARMED) || state_reg != G_TRIPPED);
      a_override_rises_only_by_reset :
      assert (!(past_valid && !past_override && guard_override) || past_rst ||
              past_state == G_INIT);
    end
  end

  // ------------------------------------------------------------ invariants
  // Proved with the properties; they make the induction step independent of
  // the threshold. The design invariants among them are also in the bound
  // checker. They need run counters wider than the stall counter.
  always_comb begin
    if (INVARIANTS) begin
      // INIT is the state for the one edge after each rst_sys edge.
      h_init_after_reset : assert (!past_valid || (state_reg == G_INIT) == past_rst);
      // The synchronizer and pulse flops hold the samples one, two and three
      // edges back.
      h_activity_pipeline :
      assert (!flushed || (activity_stage1 == activity_prev && activity_sync == activity_prev_2 &&
                         activity_prev_reg == activity_prev_3));
      // The last two sampled changes as since_restart counts them.
      h_restart_history :
      assert (!flushed || ((activity_prev != activity_prev_2) == (since_restart == RUN_WIDTH'(1)) &&
                         (since_restart != RUN_WIDTH'(2) || activity_prev_2 != activity_prev_3) &&
                         (since_restart < RELOAD_AGE || activity_prev_2 == activity_prev_3)));
      // rst_sys only lowers since_restart; below 3 no reset has counted yet.
      h_restart_order :
      assert (since_restart <= since_change &&
            (since_restart > RUN_WIDTH'(2) || since_restart == since_change));
      // No count is older than the edges since power-up.
      h_power_up_counts :
      assert (power_up_edges == RST_MIN_CYCLES ||
            (since_restart <= RUN_WIDTH'(power_up_edges) &&
             since_change <= RUN_WIDTH'(power_up_edges) &&
             owned_run <= RUN_WIDTH'(power_up_edges) &&
             short_gap_run <= RUN_WIDTH'(power_up_edges)));
      // The stall counter is at least the time since the last restart, and
      // equal to it after the first restart that follows power-up.
      h_count_not_behind : assert (!flushed || since_restart < RELOAD_AGE || count >= restart_age);
      h_count_tracks_restart :
      assert (!flushed || !restarted || since_restart < RELOAD_AGE || count == restart_age);
      // expired follows the counter one edge later.
      h_expired_after_threshold :
      assert (!flushed || since_restart < threshold + RUN_WIDTH'(1) || expired_reg);
      h_expired_tracks_restart :
      assert (!flushed || !restarted || since_restart < RELOAD_AGE ||
            expired_reg == (since_restart >= threshold + RUN_WIDTH'(1)));
      // Owned pins: the owned level two edges on, then ARMED or further.
      h_owned_arms :
      assert (!flushed || ((owned_run < RUN_WIDTH'(2) || owned) &&
                         (owned_run < RUN_WIDTH'(3) || state_reg != G_IDLE)));
      // Owned and no restart for threshold + 2 edges: TRIPPED by the stall.
      h_tripped_after_stall :
      assert (!flushed || since_restart < threshold + RUN_WIDTH'(TRIP_BUDGET) ||
            owned_run < threshold + RUN_WIDTH'(TRIP_BUDGET) || state_reg == G_TRIPPED);
      // Owned across the last rst_sys (since_restart restarted by it, not by
      // a change): TRIPPED from the edge after INIT.
      h_tripped_after_reset :
      assert (!flushed || since_restart >= since_change || since_restart < RUN_WIDTH'(4) ||
            owned_run < since_restart || state_reg == G_TRIPPED);
      // Before any restart since_restart only counts up, so a run of short
      // gaps cannot be longer than it.
      h_short_gaps_need_restart : assert (restarted || short_gap_run <= since_restart);
      if (NO_TRIP_GAP != 0) begin
        // The power-up reset is a restart.
        h_power_up_reset_restarts : assert (power_up_edges != RST_MIN_CYCLES || restarted);
      end
    end
  end

  // ------------------------------------------------------------ reachability
  // The cover tasks show that the assumptions leave the bounds' cases open:
  // a trip exactly at the budget, and an ARMED guard at the widest gap.
  always_comb begin
    if (NO_TRIP_GAP == 0) begin
      c_trip_at_budget :
      cover (past_valid && past_state == G_ARMED && state_reg == G_TRIPPED &&
             since_change == threshold + RUN_WIDTH'(TRIP_BUDGET) && owned_run >= since_change &&
             stall_threshold == THRESHOLD_MAX);
    end else begin
      c_armed_at_widest_gap :
      cover (past_valid && past_state == G_ARMED && state_reg == G_ARMED && activity_change &&
             since_restart == threshold - RUN_WIDTH'(NO_TRIP_GAP) &&
             stall_threshold == THRESHOLD_MAX);
    end
  end

endmodule
