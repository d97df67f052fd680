// Proof harness for vox_xchk_cfg_ctrl: the active set (safe set, W, L, P)
// changes only at the edge that makes a COMMIT record, never in part; a
// refused COMMIT (CFG_ERROR with tag 0x40) changes no active value, and with
// code 4 (locked) or 6 (limit below weight) not the shadow either; a COMMIT
// applied while the fault is latched or latching is refused; the active set
// keeps W >= 1, L >= W and P = 0 or >= 7. Every input free.

module vox_xchk_cfg_ctrl_props #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              s_cfg_valid,
    input logic              s_cfg_ready,
    input logic [      31:0] s_cfg_data,
    input logic              fault,
    input logic              force_safe,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic [       7:0] weight,
    input logic [      15:0] limit,
    input logic [      15:0] fault_level,
    input logic [      15:0] sweep_period,
    input logic [N_PINS-1:0] shadow_o_reg,
    input logic [N_PINS-1:0] shadow_oe_reg,
    input logic [       7:0] shadow_weight_reg,
    input logic [      15:0] shadow_limit_reg,
    input logic [      15:0] shadow_period_reg,
    input logic              m_rec_valid,
    input logic              m_rec_ready,
    input logic [      31:0] m_rec_data
);

  localparam int SET_WIDTH = 2 * N_PINS + 8 + 16 + 16;
  localparam logic [3:0] TYPE_COMMIT = 4'd5;
  localparam logic [3:0] TYPE_CFG_ERROR = 4'd6;
  localparam logic [6:0] TAG_COMMIT = 7'h40;
  localparam logic [7:0] INDEX_COMMIT = 8'h40;

  wire [SET_WIDTH-1:0] active = {safe_o, safe_oe, weight, limit, sweep_period};
  wire [SET_WIDTH-1:0] shadow = {
    shadow_o_reg, shadow_oe_reg, shadow_weight_reg, shadow_limit_reg, shadow_period_reg
  };

  logic past_valid = 1'b0;
  logic past_rst;
  logic past_rec_free;
  logic [SET_WIDTH-1:0] past_active;
  logic [SET_WIDTH-1:0] past_shadow;
  // A COMMIT word in the input register (taken at the last handshake) and
  // the lock in the cycle before it applies.
  logic word_valid = 1'b0;
  logic [31:0] word;
  logic past_word_commit;
  logic past_locked;

  always @(posedge clk_sys) begin
    past_valid       <= 1'b1;
    past_rst         <= rst_sys;
    past_rec_free    <= !m_rec_valid || m_rec_ready;
    past_active      <= active;
    past_shadow      <= shadow;
    past_word_commit <= word_valid && word[31:24] == INDEX_COMMIT;
    past_locked      <= fault || force_safe;
    // Every word applies at the edge after its handshake (no word is held).
    word_valid       <= !rst_sys && s_cfg_valid && s_cfg_ready;
    word             <= s_cfg_data;
  end

  wire checked = past_valid && !past_rst;
  wire rec_new = m_rec_valid && past_rec_free;
  wire new_commit = rec_new && m_rec_data[31:28] == TYPE_COMMIT;
  wire new_refusal = rec_new && m_rec_data[31:28] == TYPE_CFG_ERROR &&
      m_rec_data[26:20] == TAG_COMMIT;
  wire keeps_shadow = m_rec_data[19:0] == 20'd4 || m_rec_data[19:0] == 20'd6;

  always_comb begin
    m_reset_first : assume (past_valid || rst_sys);
    a_active_only_on_commit : assert (!checked || active == past_active || new_commit);
    a_refused_keeps_active : assert (!(checked && new_refusal) || active == past_active);
    a_refused_keeps_shadow :
    assert (!(checked && new_refusal && keeps_shadow) || shadow == past_shadow);
    a_locked_refused : assert (!(checked && past_word_commit && past_locked) || !new_commit);
    // The shadow keeps the field rules (codes 2 and 3 refuse the rest):
    // a lemma for the induction of the active set's rule below.
    a_shadow_legal :
    assert (!past_valid || (shadow_weight_reg != 8'd0 && shadow_limit_reg != 16'd0 &&
                            (shadow_period_reg == 16'd0 || shadow_period_reg >= 16'd7)));
    a_active_legal :
    assert (!past_valid || (weight != 8'd0 && limit >= 16'(weight) &&
                            fault_level == limit - 16'(weight) &&
                            (sweep_period == 16'd0 || sweep_period >= 16'd7)));
  end

endmodule

bind vox_xchk_cfg_ctrl vox_xchk_cfg_ctrl_props #(.N_PINS(N_PINS)) u_props (.*);
