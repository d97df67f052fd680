// Bound checker for vox_xchk_cfg_ctrl: the active set changes only whole,
// only in a commit cycle and never while the fault is latched; the active
// limits and the self-test period stay legal; self-tests start only for an accepted word; ready
// against the record register; s_cfg and m_rec stream rules; reset values.

module vox_xchk_cfg_ctrl_chk #(
    parameter int                N_PINS                = 16,
    parameter logic [N_PINS-1:0] RESET_SAFE_O          = '0,
    parameter logic [N_PINS-1:0] RESET_SAFE_OE         = '0,
    parameter int                RESET_MISMATCH_WEIGHT = 4,
    parameter int                RESET_FAULT_LIMIT     = 32,
    parameter int                RESET_SELFTEST_PERIOD = 0
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              s_cfg_valid,
    input logic              s_cfg_ready,
    input logic [      31:0] s_cfg_data,
    input logic              fault,
    input logic              force_safe,
    input logic              selftest_busy,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic [       7:0] weight,
    input logic [      15:0] limit,
    input logic [      15:0] fault_level,
    input logic [      15:0] sweep_period,
    input logic              selftest_start,
    input logic [       7:0] selftest_pin,
    input logic              m_rec_valid,
    input logic              m_rec_ready,
    input logic [      31:0] m_rec_data,
    input logic              word_valid,
    input logic [      31:0] cfg_word,
    input logic              word_makes_record,
    input logic              commit_fire,
    input logic [N_PINS-1:0] shadow_o_reg,
    input logic [N_PINS-1:0] shadow_oe_reg,
    input logic [       7:0] shadow_weight_reg,
    input logic [      15:0] shadow_limit_reg,
    input logic [      15:0] shadow_period_reg,
    input logic              poisoned
);

  `include "vox_xchk_defs.vh"

  wire [3:0] rec_type = m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB];

  // ------------------------------------------------------------ active set
  a_active_changes_only_on_commit :
  assert property (@(posedge clk_sys) !rst_sys && !commit_fire |=> $stable(
      safe_o
  ) && $stable(
      safe_oe
  ) && $stable(
      weight
  ) && $stable(
      limit
  ) && $stable(
      fault_level
  ) && $stable(
      sweep_period
  ))
  else $error("cfg_ctrl: active set changed outside a commit cycle");

  a_commit_copies_whole_shadow :
  assert property (@(posedge clk_sys) !rst_sys && commit_fire |=> safe_o == $past(
      shadow_o_reg
  ) && safe_oe == $past(
      shadow_oe_reg
  ) && weight == $past(
      shadow_weight_reg
  ) && limit == $past(
      shadow_limit_reg
  ) && sweep_period == $past(
      shadow_period_reg
  ))
  else $error("cfg_ctrl: active set after a commit differs from the shadow");

  // One-expression form for the formal flow.
  a_commit_only_unlocked :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      commit_fire |-> !fault && !force_safe && !poisoned && word_valid &&
      cfg_word[CFG_INDEX_MSB:CFG_INDEX_LSB] == CFG_COMMIT)
  else
    $error(
        "cfg_ctrl: commit with fault=%0b force_safe=%0b poison=%0b", fault, force_safe, poisoned
    );

  a_no_selftest_while_busy :
  assert property (@(posedge clk_sys) disable iff (rst_sys) selftest_busy |-> !selftest_start)
  else $error("cfg_ctrl: SELFTEST started while the self-test is busy");

  a_active_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      weight != 8'd0 && limit >= {8'd0, weight} && fault_level == limit - {8'd0, weight})
  else $error("cfg_ctrl: active weight %0d, limit %0d, level %0d", weight, limit, fault_level);

  // A nonzero period below SELFTEST_MIN_PERIOD is rejected at the write, so
  // neither set ever holds one.
  a_period_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      (sweep_period == 16'd0 || 32'(sweep_period) >= SELFTEST_MIN_PERIOD) &&
      (shadow_period_reg == 16'd0 || 32'(shadow_period_reg) >= SELFTEST_MIN_PERIOD))
  else $error("cfg_ctrl: self-test period %0d active, %0d shadow", sweep_period, shadow_period_reg);

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys |=>
      safe_o == RESET_SAFE_O && safe_oe == RESET_SAFE_OE &&
      weight == 8'(RESET_MISMATCH_WEIGHT) && limit == 16'(RESET_FAULT_LIMIT) && !poisoned &&
      sweep_period == 16'(RESET_SELFTEST_PERIOD) &&
      !m_rec_valid && !s_cfg_ready && !selftest_start)
  else $error("cfg_ctrl: not at the parameter set after rst_sys");

  // ------------------------------------------------------------ self-test start
  a_selftest_from_word :
  assert property (@(posedge clk_sys) disable iff (rst_sys) selftest_start |->
      word_valid && cfg_word[CFG_INDEX_MSB:CFG_INDEX_LSB] == CFG_SELFTEST &&
      cfg_word[CFG_VALUE_MSB:XCHK_PIN_WIDTH] == '0 && 32'(selftest_pin) < N_PINS &&
      !word_makes_record)
  else $error("cfg_ctrl: self-test started without an accepted SELFTEST word");

  // ------------------------------------------------------------ s_cfg
  a_ready_low_while_record :
  assert property (@(posedge clk_sys) m_rec_valid |-> !s_cfg_ready)
  else $error("cfg_ctrl: s_cfg_ready high while a config record waits");

  a_record_register_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      word_valid && word_makes_record |-> !m_rec_valid)
  else $error("cfg_ctrl: a config record would overwrite a waiting one");

  // Environment rule: the source holds a word until it is taken.
  a_s_cfg_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_valid && !s_cfg_ready |=> s_cfg_valid && $stable(
      s_cfg_data
  ))
  else $error("cfg_ctrl: s_cfg word withdrawn or changed before it was taken (source rule)");

  // ------------------------------------------------------------ m_rec
  a_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("cfg_ctrl: record withdrawn or changed before it was taken");

  a_rec_type_is_cfg :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_rec_valid |->
      (rec_type == EVT_COMMIT || rec_type == EVT_CFG_ERROR || rec_type == EVT_READBACK) &&
      !m_rec_data[EVT_LOST_BIT])
  else $error("cfg_ctrl: malformed config record %h", m_rec_data);

endmodule

bind vox_xchk_cfg_ctrl vox_xchk_cfg_ctrl_chk #(
    .N_PINS               (N_PINS),
    .RESET_SAFE_O         (RESET_SAFE_O),
    .RESET_SAFE_OE        (RESET_SAFE_OE),
    .RESET_MISMATCH_WEIGHT(RESET_MISMATCH_WEIGHT),
    .RESET_FAULT_LIMIT    (RESET_FAULT_LIMIT),
    .RESET_SELFTEST_PERIOD(RESET_SELFTEST_PERIOD)
) u_cfg_ctrl_chk (
    .*,
    // The waiting word and its record rule live in the common front end.
    .word_valid(u_front.word_valid),
    .cfg_word({word_index, word_value}),
    .word_makes_record(u_front.word_makes_record)
);
