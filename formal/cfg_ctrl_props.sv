// Proof harness for vox_scan_cfg_ctrl: the active set (safe_o, safe_oe,
// stall_threshold) changes only in the cycle that applies an unlocked COMMIT,
// and then takes the whole shadow; cfg_lock is the value sampled in that
// cycle, one edge after the COMMIT's handshake, as the pipeline specifies.

module vox_scan_cfg_ctrl_props #(
    parameter int N_BIDIR = 16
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
    // internal: the shadow set and its poison flag
    input logic [N_BIDIR-1:0] shadow_o_reg,
    input logic [N_BIDIR-1:0] shadow_oe_reg,
    input logic [       19:0] shadow_threshold_reg,
    input logic               poison_reg
);

  // COMMIT as the specification writes it: index 0x40, value 0 (any other
  // value is a bad value and no COMMIT).
  localparam logic [7:0] COMMIT_INDEX = 8'h40;

  // A word taken on an edge that does not sample rst_sys is applied on the
  // next edge; a handshake on an edge that samples rst_sys is void.
  logic               past_valid = 1'b0;
  logic               word_taken = 1'b0;
  logic [       31:0] word_data;

  wire                commit_applied = word_taken && (word_data == {COMMIT_INDEX, 24'd0});

  logic               past_rst;
  logic               past_commit_applied;
  logic               past_cfg_lock;
  logic               past_poison;
  logic [N_BIDIR-1:0] past_safe_o;
  logic [N_BIDIR-1:0] past_safe_oe;
  logic [       19:0] past_threshold;
  logic [N_BIDIR-1:0] past_shadow_o;
  logic [N_BIDIR-1:0] past_shadow_oe;
  logic [       19:0] past_shadow_threshold;

  always @(posedge clk_sys) begin
    past_valid            <= 1'b1;
    word_taken            <= s_cfg_valid && s_cfg_ready && !rst_sys;
    word_data             <= s_cfg_data;
    past_rst              <= rst_sys;
    past_commit_applied   <= commit_applied;
    past_cfg_lock         <= cfg_lock;
    past_poison           <= poison_reg;
    past_safe_o           <= safe_o;
    past_safe_oe          <= safe_oe;
    past_threshold        <= stall_threshold;
    past_shadow_o         <= shadow_o_reg;
    past_shadow_oe        <= shadow_oe_reg;
    past_shadow_threshold <= shadow_threshold_reg;
  end

  // Edges that do not sample rst_sys; rst_sys reloads the parameters.
  wire checked = past_valid && !past_rst;
  wire active_changed = (safe_o != past_safe_o) || (safe_oe != past_safe_oe) ||
      (stall_threshold != past_threshold);
  wire active_is_shadow = (safe_o == past_shadow_o) && (safe_oe == past_shadow_oe) &&
      (stall_threshold == past_shadow_threshold);

  // The specification requires rst_sys at power-up: before it, the input
  // register holds a power-up value that no handshake put there.
  always_comb begin
    m_reset_at_power_up : assume (past_valid || rst_sys);
  end

  always_comb begin
    a_change_only_by_unlocked_commit :
    assert (!(checked && active_changed) || (past_commit_applied && !past_cfg_lock));
    // A COMMIT after a rejected word is refused.
    a_change_needs_clean_shadow : assert (!(checked && active_changed) || !past_poison);
    a_change_takes_whole_shadow : assert (!(checked && active_changed) || active_is_shadow);
    // An unlocked COMMIT on a clean shadow lands, whole.
    a_unlocked_commit_lands :
    assert (!(checked && past_commit_applied && !past_cfg_lock && !past_poison) ||
            active_is_shadow);
  end

  // Reachability, for the cover task: a commit that changes every part of
  // the active set, and a locked COMMIT with a differing shadow.
  always_comb begin
    c_commit_changes_all :
    cover (checked && past_commit_applied && safe_o != past_safe_o && safe_oe != past_safe_oe &&
           stall_threshold != past_threshold);
    c_locked_commit_refused :
    cover (checked && past_commit_applied && past_cfg_lock && !past_poison &&
           past_shadow_o != past_safe_o);
  end

endmodule

// The poison lives in the common config front end.
bind vox_scan_cfg_ctrl vox_scan_cfg_ctrl_props #(
    .N_BIDIR(N_BIDIR)
) u_props (
    .*,
    .poison_reg(poisoned)
);
