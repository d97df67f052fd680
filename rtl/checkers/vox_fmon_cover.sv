// Test-plan cover points of vox_fmon (doc/vox_fmon.rst: records, verdict
// FSM, self-test, settings, resets and the bundle handshake), one cover
// module per unit bound like the checkers; simulation only. Counts are read
// from the coverage database of the coverage build.

// The test plan's points of every unit stay in this one file, so its module
// names cannot all match the file name.
/* verilator lint_off DECLFILENAME */

// Top level: every record type at m_evt, with lost = 1 where a refused
// record can precede it (reference-domain records but RESTART: rst_ref
// clears the lost flag), and fault in both directions.
module vox_fmon_cover (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        clk_ref,
    input logic        rst_ref,
    input logic        fault,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data
);

  `include "vox_fmon_defs.vh"

  wire evt_taken = !rst_sys && m_evt_valid && m_evt_ready;
  wire [3:0] evt_type = m_evt_data[EVT_TYPE_MSB:EVT_TYPE_LSB];
  wire evt_lost = m_evt_data[EVT_LOST_BIT];
  wire [19:0] evt_value = m_evt_data[EVT_VALUE_MSB:EVT_VALUE_LSB];

  property p_record(logic [3:0] record_type, logic lost_value);
    @(posedge clk_sys) evt_taken && evt_type == record_type && evt_lost == lost_value;
  endproperty

  c_evt_low_lost0 :
  cover property (p_record(EVT_LOW, 1'b0));
  c_evt_high_lost0 :
  cover property (p_record(EVT_HIGH, 1'b0));
  c_evt_high_lost1 :
  cover property (p_record(EVT_HIGH, 1'b1));
  c_evt_loss_lost0 :
  cover property (p_record(EVT_LOSS, 1'b0));
  c_evt_loss_lost1 :
  cover property (p_record(EVT_LOSS, 1'b1));
  c_evt_clear_lost0 :
  cover property (p_record(EVT_CLEAR, 1'b0));
  c_evt_clear_lost1 :
  cover property (p_record(EVT_CLEAR, 1'b1));
  c_evt_commit_lost0 :
  cover property (p_record(EVT_COMMIT, 1'b0));
  c_evt_cfg_error_lost0 :
  cover property (p_record(EVT_CFG_ERROR, 1'b0));
  c_evt_readback_lost0 :
  cover property (p_record(EVT_READBACK, 1'b0));
  c_evt_selftest_lost0 :
  cover property (p_record(EVT_SELFTEST, 1'b0));
  c_evt_restart_lost0 :
  cover property (p_record(EVT_RESTART, 1'b0));
  c_evt_clear_refused :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_CFG_ERROR &&
      evt_value == CFG_ERR_CLEAR_REFUSED);

  c_fault_rise_in_operation :
  cover property (@(posedge clk_ref) !rst_ref && !fault ##1 fault);
  c_fault_cleared :
  cover property (@(posedge clk_ref) !rst_ref && fault ##1 !fault);

endmodule

// Verdict unit: every FSM transition, both self-test outcomes and both
// causes, settings applied and refused, CLEAR accepted and refused, records
// refused by a full FIFO or one in its write-side reset.
module vox_fmon_verdict_cover (
    input logic       clk_ref,
    input logic       rst_ref,
    input logic [2:0] state_reg,
    input logic       boundary,
    input logic       count_accept,
    input logic       count_judged,
    input logic       timed_out,
    input logic       selftest_next,
    input logic       selftest_fail,
    input logic       armed_reg,
    input logic       periodic_due,
    input logic       settings_take,
    input logic       settings_apply,
    input logic       clear_take,
    input logic       in_range_reg,
    input logic       record_valid,
    input logic       wr_full,
    input logic       count_outside
);

  `include "vox_fmon_defs.vh"

  wire in_state_run = !rst_ref && state_reg == VERDICT_RUN;
  wire in_state_wait = !rst_ref && state_reg == VERDICT_WAIT;
  wire in_state_judge = !rst_ref && state_reg == VERDICT_JUDGE;
  wire in_state_selftest = !rst_ref && state_reg == VERDICT_SELFTEST;

  c_run_to_wait :
  cover property (@(posedge clk_ref) in_state_run && boundary);
  c_wait_to_judge :
  cover property (@(posedge clk_ref) in_state_wait && count_accept && count_judged);
  c_wait_not_judged :
  cover property (@(posedge clk_ref) in_state_wait && count_accept && !count_judged);
  c_wait_timeout :
  cover property (@(posedge clk_ref) in_state_wait && timed_out);
  c_judge_in_range :
  cover property (@(posedge clk_ref) in_state_judge && !count_outside);
  c_judge_out_of_range :
  cover property (@(posedge clk_ref) in_state_judge && count_outside);
  c_selftest_commanded :
  cover property (@(posedge clk_ref) in_state_judge && armed_reg && !periodic_due);
  c_selftest_periodic :
  cover property (@(posedge clk_ref) in_state_judge && periodic_due && !armed_reg);
  c_selftest_both_causes :
  cover property (@(posedge clk_ref) in_state_judge && periodic_due && armed_reg);
  c_selftest_pass :
  cover property (@(posedge clk_ref) in_state_selftest && !selftest_fail);
  c_selftest_fail :
  cover property (@(posedge clk_ref) in_state_selftest && selftest_fail);
  c_settings_applied :
  cover property (@(posedge clk_ref) !rst_ref && settings_apply);
  c_settings_ignored :
  cover property (@(posedge clk_ref) !rst_ref && settings_take && !settings_apply);
  c_clear_accepted :
  cover property (@(posedge clk_ref) !rst_ref && clear_take && in_range_reg);
  c_clear_refused :
  cover property (@(posedge clk_ref) !rst_ref && clear_take && !in_range_reg);
  c_record_refused :
  cover property (@(posedge clk_ref) !rst_ref && record_valid && wr_full);

endmodule

// Counter: a complete and an incomplete word, a count dropped at a full
// slot, the saturated count.
module vox_fmon_counter_cover (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        boundary_pulse,
    input logic        count_complete,
    input logic        slot_valid_reg,
    input logic        m_count_ready,
    input logic [19:0] cycle_count_reg
);

  `include "vox_fmon_defs.vh"

c_word_complete :
  cover property (@(posedge clk_sys) !rst_sys && boundary_pulse && count_complete);
  c_word_incomplete :
  cover property (@(posedge clk_sys) !rst_sys && boundary_pulse && !count_complete);
  c_word_dropped_at_slot :
  cover property (@(posedge clk_sys) !rst_sys && boundary_pulse && slot_valid_reg && !m_count_ready);
  c_count_saturated :
  cover property (@(posedge clk_sys) !rst_sys && cycle_count_reg == COUNT_MAX);

endmodule

// cfg_ctrl: a resync sent, a COMMIT, a SELFTEST_PERIOD written, a COMMIT's
// acknowledge held while the command bundle is busy again.
module vox_fmon_cfg_ctrl_cover (
    input logic clk_sys,
    input logic rst_sys,
    input logic resync_send,
    input logic commit_en,
    input logic write_en,
    input logic field_is_period,
    input logic commit_ack_valid,
    input logic m_cmd_ready
);

  c_resync_sent :
  cover property (@(posedge clk_sys) !rst_sys && resync_send);
  c_commit :
  cover property (@(posedge clk_sys) !rst_sys && commit_en);
  c_period_written :
  cover property (@(posedge clk_sys) !rst_sys && write_en && field_is_period);
  c_commit_ack_held :
  cover property (@(posedge clk_sys) !rst_sys && commit_ack_valid && !m_cmd_ready);

endmodule

// Bundle handshake: each fate the source can learn, and a cancel answered by
// a take.
module vox_fmon_bundle_cover (
    input logic       src_clk,
    input logic       src_rst,
    input logic       s_delivered,
    input logic       s_dropped,
    input logic [1:0] code_reg
);

  localparam logic [1:0] CODE_CANCEL = 2'b11;

  c_bundle_delivered :
  cover property (@(posedge src_clk) !src_rst && s_delivered);
  c_bundle_dropped :
  cover property (@(posedge src_clk) !src_rst && s_dropped);
  c_bundle_cancel_delivered :
  cover property (@(posedge src_clk) !src_rst && s_delivered && code_reg == CODE_CANCEL);

endmodule

bind vox_fmon vox_fmon_cover u_cover (.*);
bind vox_fmon_verdict vox_fmon_verdict_cover u_verdict_cover (.*);
bind vox_fmon_counter vox_fmon_counter_cover u_counter_cover (.*);
bind vox_fmon_cfg_ctrl vox_fmon_cfg_ctrl_cover u_cfg_ctrl_cover (.*);
bind vox_bundle_sync vox_fmon_bundle_cover u_fmon_bundle_cover (.*);
