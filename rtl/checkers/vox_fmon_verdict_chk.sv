// Bound checker for vox_fmon_verdict: legal FSM states, boundaries only in
// RUN, fault set by rst_ref or a verdict and lowered only by an accepted
// CLEAR, judged counts only after an answered window,
// a LOSS exactly RESP_TIMEOUT edges after its boundary, the active set
// changed only whole at a boundary, the self-test rule, the periodic
// self-test and its count, and the records written into the FIFO.

module vox_fmon_verdict_chk #(
    parameter int WINDOW = 250,
    parameter int LOW_LIMIT = 3800,
    parameter int HIGH_LIMIT = 4200,
    parameter int RESP_TIMEOUT = 16,
    parameter int SYS_PER_REF = 16,
    parameter int SELFTEST_PERIOD = 0
) (
    input logic        clk_ref,
    input logic        rst_ref,
    input logic        s_count_valid,
    input logic        s_count_ready,
    input logic [22:0] s_count_data,
    input logic        s_cmd_valid,
    input logic        s_cmd_ready,
    input logic [73:0] s_cmd_data,
    input logic        wr_full,
    input logic [ 1:0] window_index,
    input logic        fault,
    input logic        in_range,
    input logic        settings_stale,
    input logic [ 7:0] selftest_count,
    input logic        m_wr_valid,
    input logic [31:0] m_wr_data,
    input logic [ 2:0] state_reg,
    input logic        boundary,
    input logic        settings_take,
    input logic        settings_apply,
    input logic        cmd_set_legal,
    input logic        count_judged,
    input logic        awaited_chained_reg,
    input logic        clear_take,
    input logic        count_accept,
    input logic        timed_out,
    input logic        fault_set,
    input logic        fault_clear,
    input logic        record_valid,
    input logic        lost_reg,
    input logic [19:0] active_low_reg,
    input logic [19:0] active_high_reg,
    input logic [15:0] active_window_reg,
    input logic [19:0] judged_low_reg,
    input logic [19:0] judged_high_reg,
    input logic [15:0] window_count_reg,
    input logic [15:0] active_period_reg,
    input logic [15:0] period_count_reg,
    input logic        armed_reg,
    input logic        judged_below_reg,
    input logic        judged_above_reg,
    input logic [19:0] count_reg,
    input logic        count_below,
    input logic        count_above
);

  `include "vox_fmon_defs.vh"

  // Checker bookkeeping: rst_ref at the previous edge, and clk_ref edges since
  // the last boundary edge (saturating).
  logic rst_prev = 1'b1;
  int unsigned since_boundary = 0;

  always @(posedge clk_ref) begin
    rst_prev <= rst_ref;
    if (rst_ref || boundary) since_boundary <= 0;
    else if (since_boundary < 32'hFFFF_FFFF) since_boundary <= since_boundary + 1;
  end

  wire [3:0] wr_type = m_wr_data[EVT_TYPE_MSB:EVT_TYPE_LSB];
  wire [6:0] wr_tag = m_wr_data[EVT_TAG_MSB:EVT_TAG_LSB];
  wire [19:0] wr_value = m_wr_data[EVT_VALUE_MSB:EVT_VALUE_LSB];
  wire [19:0] cmd_low = s_cmd_data[CMD_LOW_LSB+:20];
  wire [19:0] cmd_high = s_cmd_data[CMD_HIGH_LSB+:20];
  wire [15:0] cmd_window = s_cmd_data[CMD_WINDOW_LSB+:16];
  wire [15:0] cmd_period = s_cmd_data[CMD_PERIOD_LSB+:16];
  wire in_judge = (state_reg == VERDICT_JUDGE);
  wire in_selftest = (state_reg == VERDICT_SELFTEST);
  wire periodic_due = active_period_reg != 0 && period_count_reg >= active_period_reg - 16'd1;

  // ------------------------------------------------------------ FSM
  a_state_legal :
  assert property (@(posedge clk_ref) disable iff (rst_ref || rst_prev)
      state_reg <= VERDICT_SELFTEST)
  else $error("verdict: illegal state %0d", state_reg);

  a_boundary_in_run :
  assert property (@(posedge clk_ref) disable iff (rst_ref) boundary |-> state_reg == VERDICT_RUN)
  else $error("verdict: boundary in state %0d", state_reg);

  a_window_counter_in_range :
  assert property (@(posedge clk_ref) disable iff (rst_ref || rst_prev)
      window_count_reg < active_window_reg)
  else $error("verdict: window counter %0d, window %0d", window_count_reg, active_window_reg);

  a_init_one_cycle :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      state_reg == VERDICT_INIT |=> state_reg == VERDICT_RUN)
  else $error("verdict: INIT held after rst_ref");

  // ------------------------------------------------------------ fault
  a_fault_rises_on_verdict :
  assert property (@(posedge clk_ref) disable iff (rst_ref || rst_prev) $rose(
      fault
  ) |-> $past(
      fault_set
  ))
  else $error("verdict: fault rose without a verdict");

  a_fault_falls_on_clear :
  assert property (@(posedge clk_ref) disable iff (rst_ref || rst_prev) $fell(
      fault
  ) |-> $past(
      fault_clear && in_range && state_reg == VERDICT_RUN
  ))
  else $error("verdict: fault fell without an accepted CLEAR");

  a_fault_sticky :
  assert property (@(posedge clk_ref) disable iff (rst_ref) fault && !fault_clear |=> fault)
  else $error("verdict: fault dropped");

  a_verdict_sets_fault :
  assert property (@(posedge clk_ref) disable iff (rst_ref) fault_set |=> fault)
  else $error("verdict: a verdict did not set fault");

  a_fault_high_after_reset :
  assert property (@(posedge clk_ref) rst_ref |=> fault)
  else $error("verdict: fault low after a rst_ref edge");

  // No "no fault" without a judged in-range window since rst_ref: the
  // in-range flag that allows CLEAR is low from rst_ref until a judgement.
  a_in_range_low_after_reset :
  assert property (@(posedge clk_ref) rst_ref |=> !in_range)
  else $error("verdict: in-range flag high after a rst_ref edge");

  a_judged_only_chained :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      count_accept && count_judged |-> awaited_chained_reg)
  else $error("verdict: count judged although the window before it was not answered");

  // ------------------------------------------------------------ timing
  a_loss_at_timeout :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      timed_out |-> since_boundary == RESP_TIMEOUT - 1)
  else $error("verdict: LOSS %0d edges after the boundary", since_boundary + 1);

  a_count_within_timeout :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      count_accept |-> since_boundary < RESP_TIMEOUT)
  else $error("verdict: count taken %0d edges after the boundary", since_boundary + 1);

  a_count_always_ready :
  assert property (@(posedge clk_ref) s_count_ready)
  else $error("verdict: count word not acknowledged");

  // ------------------------------------------------------------ settings
  a_active_changes_at_boundary :
  assert property (@(posedge clk_ref) disable iff (rst_ref || rst_prev) !($stable(
      active_low_reg
  ) && $stable(
      active_high_reg
  ) && $stable(
      active_window_reg
  )) |-> $past(
      settings_apply && boundary
  ))
  else $error("verdict: active set changed outside a boundary");

  a_reset_set :
  assert property (@(posedge clk_ref) rst_ref |=>
      int'(active_period_reg) == SELFTEST_PERIOD && period_count_reg == 0 &&
      selftest_count == 0 && !armed_reg &&
      int'(active_low_reg) == LOW_LIMIT && int'(active_high_reg) == HIGH_LIMIT &&
      int'(active_window_reg) == WINDOW && int'(judged_low_reg) == LOW_LIMIT &&
      int'(judged_high_reg) == HIGH_LIMIT && int'(window_count_reg) == WINDOW - 1 &&
      settings_stale && state_reg == VERDICT_INIT && window_index == 2'b00 && !in_range &&
      fault)
  else $error("verdict: state after rst_ref is not the reset state");

  a_settings_only_at_boundary :
  assert property (@(posedge clk_ref) disable iff (rst_ref) settings_take |-> boundary)
  else $error("verdict: settings taken outside a boundary");

  a_settings_whole :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      settings_apply |=> active_low_reg == $past(
      cmd_low
  ) && active_high_reg == $past(
      cmd_high
  ) && active_window_reg == $past(
      cmd_window
  ) && active_period_reg == $past(
      cmd_period
  ) && !settings_stale)
  else $error("verdict: settings not taken whole");

  // An illegal set taken at a boundary leaves the active set and the stale
  // flag as they were.
  a_illegal_set_ignored :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      settings_take && !cmd_set_legal |=> $stable(
      active_low_reg
  ) && $stable(
      active_high_reg
  ) && $stable(
      active_window_reg
  ) && settings_stale == $past(
      settings_stale
  ))
  else $error("verdict: an illegal set changed the settings");

  a_settings_legal :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      settings_apply |-> cmd_low >= 1 && cmd_low < cmd_high && cmd_high < COUNT_MAX &&
      int'(cmd_window) >= RESP_TIMEOUT + WINDOW_MARGIN &&
      int'(cmd_window) * SYS_PER_REF <= COUNT_MAX_INT - 1)
  else $error("verdict: illegal set %0d/%0d/%0d applied", cmd_low, cmd_high, cmd_window);

  a_judged_limits_of_the_window :
  assert property (@(posedge clk_ref) disable iff (rst_ref) boundary |=> judged_low_reg == $past(
      active_low_reg
  ) && judged_high_reg == $past(
      active_high_reg
  ))
  else $error("verdict: judged limits are not those the window ran with");

  a_commands_in_run :
  assert property (@(posedge clk_ref) s_cmd_ready |-> state_reg == VERDICT_RUN)
  else $error("verdict: command taken outside RUN");

  // ------------------------------------------------------------ self-test
  // The fail bit is the expected-value rule: each swapped compare against
  // the value worked out from equality with the judged limits and the
  // window's own judgement.
  wire expect_below = !(count_reg == judged_high_reg || judged_above_reg);
  wire expect_above = !(count_reg == judged_low_reg || judged_below_reg);

  a_selftest_rule :
  assert property (@(posedge clk_ref) disable iff (rst_ref) in_selftest |->
      m_wr_valid == !wr_full && wr_type == EVT_SELFTEST &&
      wr_tag[SELFTEST_FAIL_BIT] == (count_below != expect_below || count_above != expect_above) &&
      wr_tag[SELFTEST_BELOW_BIT] == count_below && wr_tag[SELFTEST_ABOVE_BIT] == count_above)
  else $error("verdict: SELFTEST record %h against the expected-value rule", m_wr_data);

  // Healthy comparators never fail a self-test, a count on a limit included.
  a_selftest_healthy_passes :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      in_selftest && count_below == (count_reg < judged_high_reg) &&
      count_above == (count_reg > judged_low_reg) && judged_below_reg == (count_reg < judged_low_reg) &&
      judged_above_reg == (count_reg > judged_high_reg) |-> !fault_set)
  else $error("verdict: self-test of count %0d failed with healthy comparators", count_reg);

  // A stuck-low comparator fails the self-test of any count strictly inside.
  a_selftest_inside_needs_both :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      in_selftest && count_reg > judged_low_reg && count_reg < judged_high_reg &&
      !judged_below_reg && !judged_above_reg && !(count_below && count_above) |-> fault_set)
  else
    $error(
        "verdict: self-test of count %0d inside the limits passed with a false compare", count_reg
    );

  a_selftest_when_armed_or_due :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      in_judge |=> (state_reg == VERDICT_SELFTEST) == $past(
      armed_reg || periodic_due
  ))
  else
    $error(
        "verdict: self-test run %0b, armed or due %0b",
        in_selftest,
        $past(
            armed_reg || periodic_due
        )
    );

  a_period_count :
  assert property (@(posedge clk_ref) disable iff (rst_ref) in_judge |=> period_count_reg == ($past(
      armed_reg || periodic_due
  ) ? 16'd0 : $past(
      active_period_reg
  ) == 0 ? $past(
      period_count_reg
  ) : $past(
      period_count_reg
  ) + 16'd1))
  else $error("verdict: period count %0d after JUDGE", period_count_reg);

  a_period_count_only_in_judge :
  assert property (@(posedge clk_ref) disable iff (rst_ref || rst_prev) !$past(
      in_judge
  ) |-> $stable(
      period_count_reg
  ))
  else $error("verdict: period count changed outside JUDGE");

  // One Gray step per self-test, none otherwise.
  a_selftest_count_steps :
  assert property (@(posedge clk_ref) disable iff (rst_ref || rst_prev) $past(
      in_selftest
  ) ? $countones(
      selftest_count ^ $past(selftest_count)
  ) == 1 : $stable(
      selftest_count
  ))
  else $error("verdict: self-test count %h -> %h", $past(selftest_count), selftest_count);

  // Commands are taken in RUN only, so nothing re-arms in the same cycle.
  a_selftest_disarms :
  assert property (@(posedge clk_ref) disable iff (rst_ref) in_selftest |=> !armed_reg)
  else $error("verdict: self-test armed after it ran");

  // ------------------------------------------------------------ records
  a_no_write_when_full :
  assert property (@(posedge clk_ref) m_wr_valid |-> !wr_full && !rst_ref)
  else $error("verdict: record written into a full FIFO or under rst_ref");

  a_record_types :
  assert property (@(posedge clk_ref) m_wr_valid |->
      wr_type == EVT_LOW || wr_type == EVT_HIGH || wr_type == EVT_LOSS || wr_type == EVT_CLEAR ||
      wr_type == EVT_SELFTEST || wr_type == EVT_RESTART ||
      (wr_type == EVT_CFG_ERROR && wr_tag == CFG_CLEAR[6:0] && wr_value == CFG_ERR_CLEAR_REFUSED))
  else $error("verdict: malformed record %h", m_wr_data);

  a_verdict_records :
  assert property (@(posedge clk_ref) m_wr_valid && (wr_type == EVT_LOW || wr_type == EVT_HIGH ||
      wr_type == EVT_LOSS) |-> fault_set)
  else $error("verdict: verdict record %h without a fault", m_wr_data);

  a_drop_marks_lost :
  assert property (@(posedge clk_ref) disable iff (rst_ref) record_valid && wr_full |=> lost_reg)
  else $error("verdict: dropped record not marked");

  a_lost_carried :
  assert property (@(posedge clk_ref) m_wr_valid |-> m_wr_data[EVT_LOST_BIT] == lost_reg)
  else $error("verdict: record lost bit differs from the lost flag");

  a_clear_record :
  assert property (@(posedge clk_ref) disable iff (rst_ref)
      clear_take |-> record_valid && (in_range == fault_clear))
  else $error("verdict: CLEAR without its record");

endmodule

bind vox_fmon_verdict vox_fmon_verdict_chk #(
    .WINDOW         (WINDOW),
    .LOW_LIMIT      (LOW_LIMIT),
    .HIGH_LIMIT     (HIGH_LIMIT),
    .RESP_TIMEOUT   (RESP_TIMEOUT),
    .SYS_PER_REF    (SYS_PER_REF),
    .SELFTEST_PERIOD(SELFTEST_PERIOD)
) u_verdict_chk (.*);
