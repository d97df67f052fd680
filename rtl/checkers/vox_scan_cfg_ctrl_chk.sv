// Bound checker for vox_scan_cfg_ctrl: the active set changes only whole and
// only in a commit cycle, ready against the record register, the s_cfg and
// m_rec stream rules and the reset values.

module vox_scan_cfg_ctrl_chk #(
    parameter int N_BIDIR = 16,
    parameter int STALL_CYCLES = 800000,
    parameter logic [N_BIDIR-1:0] RESET_SAFE_O = '0,
    parameter logic [N_BIDIR-1:0] RESET_SAFE_OE = '0
) (
    input logic               clk_sys,
    input logic               rst_sys,
    input logic               s_cfg_valid,
    input logic               s_cfg_ready,
    input logic [       31:0] s_cfg_data,
    input logic               cfg_lock,
    input logic [N_BIDIR-1:0] safe_o,
    input logic [N_BIDIR-1:0] safe_oe,
    input logic [       19:0] stall_threshold,
    input logic               m_rec_valid,
    input logic               m_rec_ready,
    input logic [       31:0] m_rec_data,
    input logic               word_valid_reg,
    input logic               word_makes_record,
    input logic               commit_fire,
    input logic [N_BIDIR-1:0] shadow_o_reg,
    input logic [N_BIDIR-1:0] shadow_oe_reg,
    input logic [       19:0] shadow_threshold_reg,
    input logic [N_BIDIR-1:0] active_o_next,
    input logic [N_BIDIR-1:0] active_oe_next,
    input logic [       19:0] active_threshold_next,
    input logic               rec_valid_reg,
    input logic               poison_reg
);

  `include "vox_scan_defs.vh"

  localparam logic [19:0] RESET_THRESHOLD = STALL_CYCLES[19:0];

  // Checker-only state: set once at time 0, never synthesized. Properties
  // that look back wait for one edge of history.
  bit history_ok;

  initial history_ok = 1'b0;

  always @(posedge clk_sys) history_ok <= 1'b1;

  wire active_changes = (active_o_next != safe_o) || (active_oe_next != safe_oe) ||
      (active_threshold_next != stall_threshold);

  // ------------------------------------------------------------ active set
  // One-expression forms for the formal flow.
  a_active_changes_only_on_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys) active_changes |-> commit_fire)
  else $error("cfg_ctrl: active set changes outside a commit cycle");

  a_commit_copies_whole_shadow :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_fire |->
                   active_o_next == shadow_o_reg && active_oe_next == shadow_oe_reg &&
                   active_threshold_next == shadow_threshold_reg)
  else $error("cfg_ctrl: commit does not copy the whole shadow");

  a_commit_only_unlocked :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_fire |->
                   !cfg_lock && !poison_reg && word_valid_reg)
  else $error("cfg_ctrl: commit with cfg_lock=%0b poison=%0b", cfg_lock, poison_reg);

  // Sampled-value forms on the outputs themselves.
  a_outputs_change_only_after_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys) history_ok && !$past(
      rst_sys
  ) && !($stable(
      safe_o
  ) && $stable(
      safe_oe
  ) && $stable(
      stall_threshold
  )) |-> $past(
      commit_fire
  ))
  else $error("cfg_ctrl: safe set or threshold changed without a commit");

  a_outputs_equal_shadow_after_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_fire |=> safe_o == $past(
      shadow_o_reg
  ) && safe_oe == $past(
      shadow_oe_reg
  ) && stall_threshold == $past(
      shadow_threshold_reg
  ))
  else $error("cfg_ctrl: active set after commit differs from the shadow");

  a_reset_values :
  assert property (@(posedge clk_sys) history_ok && $past(
      rst_sys
  ) |-> safe_o == RESET_SAFE_O && safe_oe == RESET_SAFE_OE && stall_threshold == RESET_THRESHOLD &&
      !poison_reg)
  else
    $error(
        "cfg_ctrl: active set %h/%h/%0d under rst_sys is not the parameter set",
        safe_o,
        safe_oe,
        stall_threshold
    );

  a_threshold_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys) history_ok && !$past(
      rst_sys
  ) |-> stall_threshold >= STALL_MIN_THRESHOLD)
  else $error("cfg_ctrl: active threshold %0d below the minimum", stall_threshold);

  // ------------------------------------------------------------ s_cfg
  a_ready_low_while_record :
  assert property (@(posedge clk_sys) rec_valid_reg |-> !s_cfg_ready)
  else $error("cfg_ctrl: s_cfg_ready high while a config record waits");

  a_ready_low_in_reset :
  assert property (@(posedge clk_sys) history_ok && $past(rst_sys) && rst_sys |-> !s_cfg_ready)
  else $error("cfg_ctrl: s_cfg_ready high under rst_sys");

  a_record_register_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   word_valid_reg && word_makes_record |-> !rec_valid_reg)
  else $error("cfg_ctrl: a config record would overwrite a waiting one");

  // Environment rule: the source holds a word until it is taken.
  a_s_cfg_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   s_cfg_valid && !s_cfg_ready |=> s_cfg_valid)
  else $error("cfg_ctrl: s_cfg_valid dropped before s_cfg_ready (source rule)");

  a_s_cfg_data_stable :
  assert property (@(posedge clk_sys) disable iff (rst_sys) s_cfg_valid && !s_cfg_ready |=> $stable(
      s_cfg_data
  ))
  else
    $error(
        "cfg_ctrl: s_cfg_data changed from %h to %h while waiting (source rule)",
        $past(
            s_cfg_data
        ),
        s_cfg_data
    );

  // ------------------------------------------------------------ m_rec
  a_rec_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   m_rec_valid && !m_rec_ready |=> m_rec_valid)
  else $error("cfg_ctrl: m_rec_valid dropped without m_rec_ready");

  a_rec_data_stable :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_rec_valid && !m_rec_ready |=> $stable(
      m_rec_data
  ))
  else
    $error(
        "cfg_ctrl: m_rec_data changed from %h to %h while waiting", $past(m_rec_data), m_rec_data
    );

  a_rec_type_is_cfg :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   m_rec_valid |-> (m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_COMMIT ||
                   m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_CFG_ERROR ||
                   m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_READBACK) &&
                   !m_rec_data[EVT_LOST_BIT])
  else $error("cfg_ctrl: malformed config record %h", m_rec_data);

  a_rec_valid_low_in_reset :
  assert property (@(posedge clk_sys) history_ok && $past(rst_sys) |-> !m_rec_valid)
  else $error("cfg_ctrl: m_rec_valid set under rst_sys");

endmodule

bind vox_scan_cfg_ctrl vox_scan_cfg_ctrl_chk #(
    .N_BIDIR      (N_BIDIR),
    .STALL_CYCLES (STALL_CYCLES),
    .RESET_SAFE_O (RESET_SAFE_O),
    .RESET_SAFE_OE(RESET_SAFE_OE)
) u_cfg_ctrl_chk (.*);
