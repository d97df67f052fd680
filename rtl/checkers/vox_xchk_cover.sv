// Test-plan cover points of vox_xchk, one cover module per unit bound like
// the checkers; simulation only. Counts are read from the coverage database
// of make coverage-vox_xchk.

// The test plan's points of every unit stay in this one file, so its module
// names cannot all match the file name.
/* verilator lint_off DECLFILENAME */

// Top level: every record type at m_evt, with lost = 0 and, where its
// source can drop, with lost = 1; every FAULT cause; the self-test record
// bits (another pin flagged, a sweep check); every reject code.
module vox_xchk_cover (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        fault,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data
);

  `include "vox_xchk_defs.vh"

  wire evt_taken = !rst_sys && m_evt_valid && m_evt_ready;
  wire [3:0] evt_type = m_evt_data[EVT_TYPE_MSB:EVT_TYPE_LSB];
  wire evt_lost = m_evt_data[EVT_LOST_BIT];
  wire [6:0] evt_tag = m_evt_data[EVT_TAG_MSB:EVT_TAG_LSB];
  wire [19:0] evt_value = m_evt_data[EVT_VALUE_MSB:EVT_VALUE_LSB];

  property p_record(logic [3:0] record_type, logic lost_value);
    @(posedge clk_sys) evt_taken && evt_type == record_type && evt_lost == lost_value;
  endproperty

  property p_error(logic [19:0] code);
    @(posedge clk_sys) evt_taken && evt_type == EVT_CFG_ERROR && evt_value == code;
  endproperty

  c_evt_mismatch_lost0 :
  cover property (p_record(EVT_MISMATCH, 1'b0));
  c_evt_mismatch_lost1 :
  cover property (p_record(EVT_MISMATCH, 1'b1));
  c_evt_fault_lost0 :
  cover property (p_record(EVT_FAULT, 1'b0));
  c_evt_fault_lost1 :
  cover property (p_record(EVT_FAULT, 1'b1));
  c_evt_selftest_pass_lost0 :
  cover property (p_record(EVT_SELFTEST_PASS, 1'b0));
  c_evt_selftest_pass_lost1 :
  cover property (p_record(EVT_SELFTEST_PASS, 1'b1));
  c_evt_selftest_fail_lost0 :
  cover property (p_record(EVT_SELFTEST_FAIL, 1'b0));
  c_evt_sweep_lost0 :
  cover property (p_record(EVT_SWEEP, 1'b0));
  c_evt_commit_lost0 :
  cover property (p_record(EVT_COMMIT, 1'b0));
  c_evt_readback_lost0 :
  cover property (p_record(EVT_READBACK, 1'b0));

  c_evt_fault_cause_limit :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_FAULT &&
      evt_tag[FAULT_CAUSE_LIMIT_BIT] && !evt_tag[FAULT_CAUSE_SELFTEST_BIT]);
  c_evt_fault_cause_selftest :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_FAULT &&
      !evt_tag[FAULT_CAUSE_LIMIT_BIT] && evt_tag[FAULT_CAUSE_SELFTEST_BIT]);
  c_evt_selftest_pass_other_pin :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_SELFTEST_PASS &&
      evt_value[SELFTEST_SEEN_OTHER_BIT]);
  c_evt_selftest_fail_sweep :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_SELFTEST_FAIL &&
      evt_value[SELFTEST_SWEEP_BIT]);
  c_evt_selftest_fail_command :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_SELFTEST_FAIL &&
      !evt_value[SELFTEST_SWEEP_BIT]);
  c_evt_sweep_failed_tag :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_SWEEP &&
      evt_tag[SWEEP_FAILED_TAG_BIT]);
  c_evt_readback_sweep_count :
  cover property (@(posedge clk_sys) evt_taken && evt_type == EVT_READBACK &&
      evt_tag == CFG_SWEEP_COUNT[6:0] && evt_value != 20'd0);

  c_cfg_error_bad_index :
  cover property (p_error(CFG_ERR_BAD_INDEX));
  c_cfg_error_bad_value :
  cover property (p_error(CFG_ERR_BAD_VALUE));
  c_cfg_error_below_min :
  cover property (p_error(CFG_ERR_BELOW_MIN));
  c_cfg_error_locked :
  cover property (p_error(CFG_ERR_LOCKED));
  c_cfg_error_poisoned :
  cover property (p_error(CFG_ERR_POISONED));
  c_cfg_error_limit_below_weight :
  cover property (p_error(CFG_ERR_LIMIT_BELOW_WEIGHT));
  c_cfg_error_selftest_busy :
  cover property (p_error(CFG_ERR_SELFTEST_BUSY));

  c_fault_latched :
  cover property (@(posedge clk_sys) !rst_sys && fault);

endmodule

// Comparator and output stage: the injected pin holds while B changes on
// it, an invalid compare while the channels disagree, the fault taking the
// injected pin at its injection edge.
module vox_xchk_compare_cover #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              a_valid,
    input logic [N_PINS-1:0] b_o,
    input logic [N_PINS-1:0] inject_mask,
    input logic [N_PINS-1:0] disagree,
    input logic              force_safe,
    input logic [N_PINS-1:0] out_o_reg
);

  c_compare_inject_hold_on_change :
  cover property (@(posedge clk_sys) !rst_sys && !force_safe &&
      ((inject_mask & (b_o ^ out_o_reg)) != '0));
  c_compare_invalid_while_disagreeing :
  cover property (@(posedge clk_sys) !rst_sys && !a_valid && disagree != '0);
  c_compare_force_over_inject :
  cover property (@(posedge clk_sys) !rst_sys && force_safe && inject_mask != '0);
  c_compare_disagree_several_pins :
  cover property (@(posedge clk_sys) !rst_sys && a_valid && !$onehot0(disagree & ~inject_mask));

endmodule

// Counter and fault latch: both causes at one edge, a latch on a decrement
// (a lowered limit), saturation, a MISMATCH dropped, a MISMATCH that names
// more pins, a compare counted beside an injection.
module vox_xchk_bucket_cover #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              disc_seen,
    input logic              limit_hit,
    input logic              selftest_fail,
    input logic              fault_latch,
    input logic [      15:0] count_reg,
    input logic              mismatch_drop,
    input logic              mismatch_push,
    input logic              more_pins,
    input logic [N_PINS-1:0] check_mask
);

  c_bucket_latch_both_causes :
  cover property (@(posedge clk_sys) !rst_sys && fault_latch && limit_hit && selftest_fail);
  c_bucket_latch_on_decrement :
  cover property (@(posedge clk_sys) !rst_sys && fault_latch && limit_hit && !disc_seen);
  c_bucket_saturated :
  cover property (@(posedge clk_sys) !rst_sys && disc_seen && count_reg == 16'hFFFF);
  c_bucket_mismatch_dropped :
  cover property (@(posedge clk_sys) !rst_sys && mismatch_drop);
  c_bucket_mismatch_more_pins :
  cover property (@(posedge clk_sys) !rst_sys && mismatch_push && more_pins);
  c_bucket_counted_beside_injection :
  cover property (@(posedge clk_sys) !rst_sys && disc_seen && check_mask != '0);

endmodule

// Self-test and sweep: each start kind, a sweep kept waiting by a busy
// injector, a completed sweep, a failed sweep check, both records at one
// edge, a SWEEP record dropped, wait saturated.
module vox_xchk_selftest_cover (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        command_start,
    input logic        sweep_start,
    input logic        sweep_due,
    input logic        injector_busy,
    input logic        sweep_done,
    input logic        sweep_check_fail,
    input logic        result_push,
    input logic        sweep_push,
    input logic        result_drop,
    input logic        sweep_drop,
    input logic [15:0] sweep_wait_reg
);

  c_selftest_command_start :
  cover property (@(posedge clk_sys) !rst_sys && command_start);
  c_selftest_sweep_start :
  cover property (@(posedge clk_sys) !rst_sys && sweep_start);
  c_selftest_sweep_due_while_busy :
  cover property (@(posedge clk_sys) !rst_sys && sweep_due && injector_busy);
  c_selftest_sweep_done :
  cover property (@(posedge clk_sys) !rst_sys && sweep_done);
  c_selftest_sweep_check_failed :
  cover property (@(posedge clk_sys) !rst_sys && sweep_check_fail);
  c_selftest_result_and_sweep_one_edge :
  cover property (@(posedge clk_sys) !rst_sys && result_push && sweep_push);
  c_selftest_result_dropped :
  cover property (@(posedge clk_sys) !rst_sys && result_drop);
  c_selftest_sweep_dropped :
  cover property (@(posedge clk_sys) !rst_sys && sweep_drop);
  c_selftest_wait_saturated :
  cover property (@(posedge clk_sys) !rst_sys && sweep_wait_reg == 16'hFFFF);

endmodule

// Skew line: the valid line filling after rst_sys (a_valid low, then high).
module vox_xchk_skew_line_cover (
    input logic clk_sys,
    input logic rst_sys,
    input logic a_valid
);

  c_skew_line_valid_rises :
  cover property (@(posedge clk_sys) !rst_sys && !a_valid ##1 a_valid);

endmodule

bind vox_xchk vox_xchk_cover u_vox_xchk_cover (.*);
bind vox_xchk_compare vox_xchk_compare_cover #(.N_PINS(N_PINS)) u_compare_cover (.*);
bind vox_xchk_bucket vox_xchk_bucket_cover #(.N_PINS(N_PINS)) u_bucket_cover (.*);
bind vox_xchk_selftest vox_xchk_selftest_cover u_selftest_cover (.*);
bind vox_xchk_skew_line vox_xchk_skew_line_cover u_skew_line_cover (.*);
