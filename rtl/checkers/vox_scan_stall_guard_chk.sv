// Bound checker for vox_scan_stall_guard: override and status against the FSM,
// release only through Test-Logic-Reset, stall counter and trip decision, the
// trip and no-trip bounds with the counter, expired and FSM against the time
// since the last activity, the STATUS outputs, record stream rules and the
// rst_sys minimum hold.

module vox_scan_stall_guard_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        tck_activity,
    input logic        instr_extest,
    input logic        tap_tlr,
    input logic [19:0] stall_threshold,
    input logic        guard_override,
    input logic        guard_tripped,
    input logic        cfg_lock,
    input logic [ 1:0] guard_state,
    input logic        guard_owned,
    input logic [19:0] stall_count,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [31:0] m_rec_data,
    input logic        owned,
    input logic        extest_sync,
    input logic        tlr_sync,
    input logic        activity_sync,
    input logic        activity_prev_reg,
    input logic        activity_pulse,
    input logic [19:0] stall_count_reg,
    input logic        expired_reg,
    input logic [ 1:0] state_reg,
    input logic [ 1:0] state_next,
    input logic        trip_event,
    input logic        release_event,
    input logic        trip_valid_reg,
    input logic        release_valid_reg,
    input logic        lost_pending_reg
);

  `include "vox_scan_defs.vh"

  localparam int RST_MIN_CYCLES = 4;
  localparam logic [19:0] STALL_COUNT_MAX = '1;

  // clk_sys edges seen since time 0, saturating: properties that look back
  // wait until that history exists, so the random initial state of the
  // sampled-value history cannot fire them.
  // Checker-only state: set once at time 0, never synthesized.
  int unsigned edge_count;

  initial edge_count = 0;

  always @(posedge clk_sys) begin
    if (edge_count < RST_MIN_CYCLES + 1) edge_count <= edge_count + 1;
  end

  wire history_ok = (edge_count >= RST_MIN_CYCLES);
  wire rec_handshake = m_rec_valid && m_rec_ready;

  // ------------------------------------------------------------ reset hold
  a_rst_sys_min_hold :
  assert property (@(posedge clk_sys) history_ok && $fell(
      rst_sys
  ) |-> $past(
      rst_sys, 2
  ) && $past(
      rst_sys, 3
  ) && $past(
      rst_sys, 4
  ))
  else $error("stall_guard: rst_sys released after fewer than %0d cycles", RST_MIN_CYCLES);

  // ------------------------------------------------------------ override and status
  a_override_only_tripped_or_init :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   guard_override |-> (state_reg == GUARD_TRIPPED || state_reg == GUARD_INIT))
  else $error("stall_guard: guard_override set in state %0d", state_reg);

  // Previous-edge samples, for properties written as one expression.
  logic rst_sys_past;
  logic owned_past;

  always @(posedge clk_sys) begin
    rst_sys_past <= rst_sys;
    owned_past   <= owned;
  end

  // The override comes only from TRIPPED or, loaded under rst_sys, from the
  // owned level: one-expression form for the formal flow, then the
  // sampled-value form.
  a_override_source :
  assert property (@(posedge clk_sys) !history_ok || !guard_override ||
                   state_reg == GUARD_TRIPPED ||
                   (state_reg == GUARD_INIT && rst_sys_past && owned_past))
  else $error("stall_guard: guard_override set in state %0d outside TRIPPED", state_reg);

  a_override_source_seq :
  assert property (@(posedge clk_sys) history_ok && guard_override |->
                   state_reg == GUARD_TRIPPED || (state_reg == GUARD_INIT && $past(
      rst_sys
  ) && $past(
      owned
  )))
  else $error("stall_guard: guard_override set in state %0d outside TRIPPED", state_reg);

  a_override_matches_state :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   state_reg != GUARD_INIT |-> guard_override == (state_reg == GUARD_TRIPPED))
  else $error("stall_guard: guard_override=%0b in state %0d", guard_override, state_reg);

  a_override_follows_owned_in_reset :
  assert property (@(posedge clk_sys) history_ok && $past(
      rst_sys
  ) |-> guard_override == $past(
      owned
  ))
  else
    $error(
        "stall_guard: under rst_sys guard_override=%0b, owned was %0b", guard_override, $past(owned)
    );

  a_tripped_matches_state :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   guard_tripped == (state_reg == GUARD_TRIPPED))
  else $error("stall_guard: guard_tripped=%0b in state %0d", guard_tripped, state_reg);

  a_tripped_low_in_reset :
  assert property (@(posedge clk_sys) history_ok && $past(rst_sys) |-> !guard_tripped)
  else $error("stall_guard: guard_tripped set under rst_sys");

  a_override_locks_cfg :
  assert property (@(posedge clk_sys) history_ok && guard_override |-> cfg_lock)
  else $error("stall_guard: guard_override set but cfg_lock clear");

  a_init_after_reset :
  assert property (@(posedge clk_sys) history_ok && $past(rst_sys) |-> state_reg == GUARD_INIT)
  else $error("stall_guard: state %0d under rst_sys", state_reg);

  // The STATUS outputs are the state flop, the owned level and the counter.
  a_status_outputs :
  assert property (@(posedge clk_sys) guard_state == state_reg &&
                   guard_owned == (extest_sync && !tlr_sync) && stall_count == stall_count_reg &&
                   cfg_lock == (guard_owned || guard_state != GUARD_IDLE))
  else
    $error(
        "stall_guard: STATUS outputs state=%0d owned=%0b count=%0d lock=%0b",
        guard_state,
        guard_owned,
        stall_count,
        cfg_lock
    );

  // ------------------------------------------------------------ release
  // One-expression form for the formal flow, and the sampled-value form.
  a_tripped_held_without_tlr :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   (state_reg == GUARD_TRIPPED && !tlr_sync) |-> state_next == GUARD_TRIPPED)
  else $error("stall_guard: TRIPPED left without tap_tlr");

  a_tripped_held_without_tlr_seq :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   (state_reg == GUARD_TRIPPED && !tlr_sync) |=> state_reg == GUARD_TRIPPED)
  else $error("stall_guard: TRIPPED left without tap_tlr (next state %0d)", state_reg);

  a_tripped_exits_to_idle :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   (state_reg == GUARD_TRIPPED && tlr_sync) |-> state_next == GUARD_IDLE)
  else $error("stall_guard: TRIPPED with tap_tlr goes to %0d, not IDLE", state_next);

  // The override falls through Test-Logic-Reset, or leaving rst_sys with the
  // pins no longer owned.
  logic       override_past;
  logic       tlr_sync_past;
  logic [1:0] state_past;

  always @(posedge clk_sys) begin
    override_past <= guard_override;
    tlr_sync_past <= tlr_sync;
    state_past    <= state_reg;
  end

  a_override_falls_only_by_tlr :
  assert property (@(posedge clk_sys) history_ok && !rst_sys_past && override_past &&
                   !guard_override |-> tlr_sync_past || state_past == GUARD_INIT)
  else $error("stall_guard: guard_override fell without tap_tlr");

  // ------------------------------------------------------------ trip bounds
  // Measured at the synchronizer inputs as clk_sys samples them. Activity is
  // a change of the sampled tck_activity; since_change counts edges since
  // the last one. since_restart also counts rst_sys, which restarts the
  // stall counter as a change two edges earlier would. Both start as if a
  // change had just been seen, which the free power-up synchronizer contents
  // allow. The bounds hold for a threshold that has not changed over the
  // window.
  localparam int unsigned RUN_MAX = 32'h00FF_FFFF;
  localparam int unsigned TRIP_BOUND = 4;
  localparam int unsigned TRIP_BUDGET = 2;
  localparam int unsigned NO_TRIP_MARGIN = 2;
  localparam int unsigned SHORT_GAP_WINDOW_EXTRA = 4;

  logic activity_prev;
  logic [19:0] threshold_prev;
  int unsigned since_change = 0;
  int unsigned since_restart = 0;
  // A restart after the power-up contents have left the pipeline: from then
  // on the stall counter equals since_restart (from 3 on).
  logic restarted = 1'b0;
  int unsigned owned_run = 0;
  int unsigned threshold_run = 0;
  int unsigned short_gap_run = 0;

  wire activity_change = (tck_activity != activity_prev);
  wire [31:0] threshold = 32'(stall_threshold);

  always @(posedge clk_sys) begin
    activity_prev  <= tck_activity;
    threshold_prev <= stall_threshold;
    if (activity_change) since_change <= 1;
    else if (since_change < RUN_MAX) since_change <= since_change + 1;
    if (activity_change) since_restart <= 1;
    else if (rst_sys && since_restart >= 2) since_restart <= 3;
    else if (since_restart < RUN_MAX) since_restart <= since_restart + 1;
    if ((activity_change && edge_count >= 1) || (rst_sys && edge_count >= 2)) restarted <= 1'b1;
    if (!(instr_extest && !tap_tlr)) owned_run <= 0;
    else if (owned_run < RUN_MAX) owned_run <= owned_run + 1;
    if (stall_threshold != threshold_prev) threshold_run <= 0;
    else if (threshold_run < RUN_MAX) threshold_run <= threshold_run + 1;
    if (!(since_restart + NO_TRIP_MARGIN <= threshold)) short_gap_run <= 0;
    else if (short_gap_run < RUN_MAX) short_gap_run <= short_gap_run + 1;
  end

  // Requirement: owned and no activity for threshold + 4 cycles trips; the
  // specification's budget lands the override at threshold + 2.
  a_trip_bound :
  assert property (@(posedge clk_sys) since_change >= threshold + TRIP_BOUND &&
                   owned_run >= threshold + TRIP_BOUND &&
                   threshold_run >= threshold + TRIP_BOUND |-> guard_override)
  else $error("stall_guard: no override %0d cycles after the last activity", since_change);

  a_trip_budget :
  assert property (@(posedge clk_sys) since_change >= threshold + TRIP_BUDGET &&
                   owned_run >= threshold + TRIP_BUDGET &&
                   threshold_run >= threshold + TRIP_BUDGET |-> guard_override)
  else $error("stall_guard: no override %0d cycles after the last activity", since_change);

  // No stall trip while restarts have come at most threshold - 2 cycles
  // apart over the last threshold + 4 edges (the requirement's threshold - 4
  // period is inside this).
  a_no_trip_after_short_gaps :
  assert property (@(posedge clk_sys) history_ok && !rst_sys_past && state_past == GUARD_ARMED &&
                   state_reg == GUARD_TRIPPED &&
                   threshold_run >= threshold + SHORT_GAP_WINDOW_EXTRA |->
                   short_gap_run < threshold + SHORT_GAP_WINDOW_EXTRA)
  else
    $error(
        "stall_guard: stall trip after %0d edges of restarts at most %0d apart",
        short_gap_run,
        threshold - NO_TRIP_MARGIN
    );

  // The same from power-up: rst_sys on the first 4 edges, then restarts at
  // most threshold - 2 cycles apart and one threshold on every edge so far.
  logic short_gaps_since_power_up = 1'b1;

  always @(posedge clk_sys) begin
    if ((edge_count < RST_MIN_CYCLES && !rst_sys) ||
        (edge_count >= 1 && (since_restart + NO_TRIP_MARGIN > threshold ||
                             stall_threshold != threshold_prev)))
      short_gaps_since_power_up <= 1'b0;
  end

  a_no_trip_with_short_gaps :
  assert property (@(posedge clk_sys) history_ok && short_gaps_since_power_up &&
                   since_restart + NO_TRIP_MARGIN <= threshold && !rst_sys_past &&
                   state_past == GUARD_ARMED |-> state_reg != GUARD_TRIPPED)
  else
    $error(
        "stall_guard: stall trip with every restart since power-up at most %0d apart",
        threshold - NO_TRIP_MARGIN
    );

  // ------------------------------------------------------------ activity invariants
  // What the bounds rest on, as the stall_guard proofs state it: the stall
  // counter, expired and the FSM against the time since the last restart.
  // From edge 3 on the synchronizer and pulse flops hold sampled inputs only.
  localparam int unsigned FLUSH_EDGES = 3;
  localparam int unsigned RELOAD_AGE = 3;

  wire flushed = (edge_count >= FLUSH_EDGES);
  wire [31:0] restart_age = (since_restart > 32'(STALL_COUNT_MAX)) ?
      32'(STALL_COUNT_MAX) : since_restart;

  a_activity_pipeline :
  assert property (@(posedge clk_sys) flushed |-> activity_sync == $past(
      tck_activity, 2
  ) && activity_prev_reg == $past(
      tck_activity, 3
  ))
  else $error("stall_guard: activity synchronizer does not hold the samples two and three back");

  a_init_only_after_reset :
  assert property (@(posedge clk_sys) history_ok && state_reg == GUARD_INIT |-> $past(rst_sys))
  else $error("stall_guard: INIT without rst_sys on the edge before");

  a_count_not_behind_activity :
  assert property (@(posedge clk_sys) flushed && since_restart >= RELOAD_AGE |->
                   32'(stall_count_reg) >= restart_age)
  else
    $error(
        "stall_guard: stall count %0d below the %0d edges since the last restart",
        stall_count_reg,
        restart_age
    );

  a_count_tracks_activity :
  assert property (@(posedge clk_sys) flushed && restarted && since_restart >= RELOAD_AGE |->
                   32'(stall_count_reg) == restart_age)
  else
    $error(
        "stall_guard: stall count %0d, %0d edges since the last restart",
        stall_count_reg,
        restart_age
    );

  a_expired_after_threshold :
  assert property (@(posedge clk_sys) flushed && since_restart >= 32'(threshold_prev) + 1 |->
                   expired_reg)
  else $error("stall_guard: expired clear %0d edges after the last restart", since_restart);

  a_expired_tracks_activity :
  assert property (@(posedge clk_sys) flushed && restarted && since_restart >= RELOAD_AGE |->
                   expired_reg == (since_restart >= 32'(threshold_prev) + 1))
  else
    $error(
        "stall_guard: expired=%0b %0d edges after the last restart, threshold %0d",
        expired_reg,
        since_restart,
        threshold_prev
    );

  a_owned_arms :
  assert property (@(posedge clk_sys) flushed && owned_run >= 2 |->
                   owned && (owned_run < 3 || state_reg != GUARD_IDLE))
  else $error("stall_guard: owned for %0d edges, owned=%0b state %0d", owned_run, owned, state_reg);

  a_tripped_after_stall :
  assert property (@(posedge clk_sys) flushed && since_restart >= threshold + TRIP_BUDGET &&
                   owned_run >= threshold + TRIP_BUDGET &&
                   threshold_run >= threshold + TRIP_BUDGET |-> state_reg == GUARD_TRIPPED)
  else $error("stall_guard: state %0d %0d edges after the last restart", state_reg, since_restart);

  // Owned across the last rst_sys (since_restart restarted by it, not by a
  // change): TRIPPED from the edge after INIT.
  a_tripped_after_reset :
  assert property (@(posedge clk_sys) flushed && since_restart < since_change &&
                   since_restart >= 4 && owned_run >= since_restart |->
                   state_reg == GUARD_TRIPPED)
  else $error("stall_guard: state %0d %0d edges after an owned rst_sys", state_reg, since_restart);

  // ------------------------------------------------------------ trip decision
  a_trip_on_expiry :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   (state_reg == GUARD_ARMED && owned && expired_reg) |->
                   state_next == GUARD_TRIPPED)
  else $error("stall_guard: ARMED, owned and expired but next state %0d", state_next);

  a_no_trip_without_expiry :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   (state_reg == GUARD_ARMED && !expired_reg) |-> state_next != GUARD_TRIPPED)
  else $error("stall_guard: ARMED trips without the expired flag");

  a_idle_never_trips :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   state_reg == GUARD_IDLE |-> state_next != GUARD_TRIPPED)
  else $error("stall_guard: IDLE goes straight to TRIPPED");

  a_pulse_reloads_counter :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   activity_pulse |=> stall_count_reg == STALL_RELOAD_VALUE && !expired_reg)
  else
    $error("stall_guard: activity pulse left count=%0d expired=%0b", stall_count_reg, expired_reg);

  a_counter_counts :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   !activity_pulse && stall_count_reg != STALL_COUNT_MAX |=>
                   stall_count_reg == $past(
      stall_count_reg
  ) + 20'd1)
  else
    $error(
        "stall_guard: counter went from %0d to %0d without a pulse",
        $past(
            stall_count_reg
        ),
        stall_count_reg
    );

  a_counter_saturates :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   !activity_pulse && stall_count_reg == STALL_COUNT_MAX |=>
                   stall_count_reg == STALL_COUNT_MAX)
  else $error("stall_guard: saturated counter wrapped to %0d", stall_count_reg);

  a_expired_matches_compare :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   !activity_pulse |=> expired_reg == ($past(
      stall_count_reg
  ) >= $past(
      stall_threshold
  )))
  else
    $error(
        "stall_guard: expired=%0b for count %0d, threshold %0d",
        expired_reg,
        $past(
            stall_count_reg
        ),
        $past(
            stall_threshold
        )
    );

  // ------------------------------------------------------------ records
  a_rec_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   m_rec_valid && !m_rec_ready |=> m_rec_valid)
  else $error("stall_guard: m_rec_valid dropped without m_rec_ready");

  a_rec_data_stable :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_rec_valid && !m_rec_ready |=> $stable(
      m_rec_data
  ))
  else
    $error(
        "stall_guard: m_rec_data changed from %h to %h while waiting", $past(m_rec_data), m_rec_data
    );

  a_rec_type_is_guard :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   m_rec_valid |-> (m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_TRIP ||
                   m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_RELEASE) &&
                   m_rec_data[EVT_TAG_MSB:EVT_TAG_LSB] == '0)
  else $error("stall_guard: malformed record %h", m_rec_data);

  a_trip_and_release_exclusive :
  assert property (@(posedge clk_sys) disable iff (rst_sys) !(trip_event && release_event))
  else $error("stall_guard: TRIP and RELEASE in the same cycle");

  // With both slots full and none handed over, a new record is dropped and
  // must leave the lost flag for the next record that enters a slot.
  a_drop_sets_lost :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   (trip_event || release_event) && trip_valid_reg && release_valid_reg &&
                   !rec_handshake |=> lost_pending_reg)
  else $error("stall_guard: a record was dropped without setting the lost flag");

  a_reset_clears_records :
  assert property (@(posedge clk_sys) history_ok && $past(
      rst_sys
  ) |-> !m_rec_valid && !lost_pending_reg)
  else $error("stall_guard: record slots or lost flag not cleared by rst_sys");

endmodule

bind vox_scan_stall_guard vox_scan_stall_guard_chk u_stall_guard_chk (.*);
