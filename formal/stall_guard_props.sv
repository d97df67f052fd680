// Proof harness for vox_scan_stall_guard: where the override may come from,
// release only through the synchronized Test-Logic-Reset level, and the trip
// and no-trip bounds at a small threshold. One model step per clk_sys edge;
// tck_activity, instr_extest and tap_tlr are free inputs sampled by it.

module vox_scan_stall_guard_props #(
    // Which bound the task proves: the trip bound, or no trip with activity
    // changes at most NO_TRIP_GAP cycles apart (0: no such assumption).
    parameter int NO_TRIP_GAP   = 0,
    // Without a gap assumption: prove the local no-trip form instead of the
    // trip bound (two tasks, each proof smaller).
    parameter bit LOCAL_NO_TRIP = 1'b0,
    parameter int THRESHOLD_MIN = 8,
    parameter int THRESHOLD_MAX = 12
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
    input logic [ 1:0] state_reg
);

  // Guard state codes as the specification's STATUS field numbers them.
  localparam logic [1:0] G_INIT = 2'd0;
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
  localparam logic [7:0] RUN_MAX = 8'hFF;

  localparam logic [2:0] RST_MIN_CYCLES = 3'd4;

  // ------------------------------------------------------------ bookkeeping
  logic        past_valid = 1'b0;
  // Edges since power-up, saturating at the minimum rst_sys hold.
  logic [ 2:0] power_up_edges = 3'd0;
  // Two edges seen: a value sampled one edge back is itself a loaded flop.
  logic        past_valid_2 = 1'b0;
  logic        past_rst;
  logic        past_owned;
  logic        past_override;
  logic        past_tlr_sync;
  logic [ 1:0] past_state;
  logic [19:0] past_threshold;
  // Activity at the synchronizer input: a change of tck_activity between two
  // clk_sys samples. since_change counts edges since the last step with a
  // change (1 on the edge after it); the count starts as if a change had
  // just been seen, which the free power-up synchronizer contents allow.
  logic        activity_prev;
  logic [ 7:0] since_change = 8'd0;
  // For the no-trip gap: edges since the stall counter's last restart as the
  // inputs show it. rst_sys restarts the counter as a change seen two edges
  // earlier would, so it counts as one; the count starts saturated and
  // rst_sys at power-up sets it.
  logic [ 7:0] since_restart = RUN_MAX;
  // Consecutive edges at which the last restart was at most threshold - 2
  // edges back: the local form of the no-trip bound, as a bound checker can
  // state it without an assumption on the whole run.
  logic [ 7:0] short_gap_run = 8'd0;
  // Consecutive steps with the pins test-owned at the synchronizer inputs.
  logic [ 7:0] owned_run = 8'd0;

  wire         activity_change = (tck_activity != activity_prev);
  wire         owned_input = instr_extest && !tap_tlr;
  wire  [ 7:0] threshold = stall_threshold[7:0];

  always @(posedge clk_sys) begin
    past_valid   <= 1'b1;
    past_valid_2 <= past_valid;
    if (power_up_edges != RST_MIN_CYCLES) power_up_edges <= power_up_edges + 3'd1;
    past_rst       <= rst_sys;
    past_owned     <= owned;
    past_override  <= guard_override;
    past_tlr_sync  <= tlr_sync;
    past_state     <= state_reg;
    past_threshold <= stall_threshold;
    activity_prev  <= tck_activity;
    if (activity_change) since_change <= 8'd1;
    else if (since_change != RUN_MAX) since_change <= since_change + 8'd1;
    if (activity_change) since_restart <= 8'd1;
    else if (rst_sys && since_restart >= 8'd2) since_restart <= 8'd3;
    else if (since_restart != RUN_MAX) since_restart <= since_restart + 8'd1;
    if (!(since_restart <= threshold - 8'(NO_TRIP_MARGIN))) short_gap_run <= 8'd0;
    else if (short_gap_run != RUN_MAX) short_gap_run <= short_gap_run + 8'd1;
    if (!owned_input) owned_run <= 8'd0;
    else if (owned_run != RUN_MAX) owned_run <= owned_run + 8'd1;
  end

  // ------------------------------------------------------------ environment
  // A small constant threshold, so that the bounds are reached in few steps;
  // the active threshold changes only in a COMMIT, which the guard's lock
  // keeps out of an EXTEST session.
  always_comb begin
    m_threshold_range :
    assume (stall_threshold >= THRESHOLD_MIN && stall_threshold <= THRESHOLD_MAX);
    m_threshold_constant : assume (!past_valid || stall_threshold == past_threshold);
    // The no-trip bound counts from power-up: the specification requires
    // rst_sys at power-up, held for at least four cycles, which flushes the
    // synchronizers' power-up contents.
    m_reset_at_power_up : assume (power_up_edges == RST_MIN_CYCLES || rst_sys || NO_TRIP_GAP == 0);
    if (NO_TRIP_GAP != 0) begin
      m_activity_gap : assume (!past_valid || since_restart <= threshold - 8'(NO_TRIP_GAP));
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
      assert (!(since_change >= threshold + 8'(TRIP_BOUND) &&
                owned_run >= threshold + 8'(TRIP_BOUND)) || guard_override);
      a_trip_budget :
      assert (!(since_change >= threshold + 8'(TRIP_BUDGET) &&
                owned_run >= threshold + 8'(TRIP_BUDGET)) || guard_override);
    end else if (NO_TRIP_GAP == 0) begin
      a_no_trip_after_short_gaps :
      assert (!(past_valid && !past_rst && past_state == G_ARMED && state_reg == G_TRIPPED) ||
              short_gap_run < threshold + 8'(SHORT_GAP_WINDOW_EXTRA));
    end else begin
      // No stall trip: the override rises only through rst_sys or INIT.
      a_no_stall_trip :
      assert (!(past_valid && !past_rst && past_state == G_ARMED) || state_reg != G_TRIPPED);
      a_override_rises_only_by_reset :
      assert (!(past_valid && !past_override && guard_override) || past_rst ||
              past_state == G_INIT);
    end
  end

  // ------------------------------------------------------------ reachability
  // The cover tasks show that the assumptions leave the bounds' cases open:
  // a trip exactly at the budget, and an ARMED guard at the widest gap.
  always_comb begin
    if (NO_TRIP_GAP == 0) begin
      c_trip_at_budget :
      cover (past_valid && past_state == G_ARMED && state_reg == G_TRIPPED &&
             since_change == threshold + 8'(TRIP_BUDGET) && owned_run >= since_change &&
             threshold == 8'(THRESHOLD_MAX));
    end else begin
      c_armed_at_widest_gap :
      cover (past_valid && past_state == G_ARMED && state_reg == G_ARMED && activity_change &&
             since_restart == threshold - 8'(NO_TRIP_GAP) && threshold == 8'(THRESHOLD_MAX));
    end
  end

endmodule
