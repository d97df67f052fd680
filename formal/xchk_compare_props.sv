// Proof harness for vox_xchk_compare: the output precedence (rst_sys, the
// forced safe set, the injected pin's hold, an invalid compare or a
// disagreement to the safe set, else B), so that a pin follows B only after
// an agreeing valid compare; and the stage-1 flops (flags, the
// any-disagreement without the injected pin, B's values). Expected values
// are written from the specification's tables, not from the design.

module vox_xchk_compare_props #(
    parameter integer              N_PINS        = 3,
    parameter         [N_PINS-1:0] RESET_SAFE_O  = {N_PINS{1'b0}},
    parameter         [N_PINS-1:0] RESET_SAFE_OE = {N_PINS{1'b0}}
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic [N_PINS-1:0] a_dly_o,
    input logic [N_PINS-1:0] a_dly_oe,
    input logic              a_valid,
    input logic [N_PINS-1:0] b_o,
    input logic [N_PINS-1:0] b_oe,
    input logic [N_PINS-1:0] inject_mask,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic              force_safe,
    input logic [N_PINS-1:0] out_o,
    input logic [N_PINS-1:0] out_oe,
    input logic              mismatch_any,
    input logic [N_PINS-1:0] diff_o,
    input logic [N_PINS-1:0] diff_oe,
    input logic [N_PINS-1:0] stage_b_o,
    input logic [N_PINS-1:0] stage_b_oe
);

  // The specification's compare: o compared whatever oe says; the injected
  // pin sees A inverted from B.
  wire  [N_PINS-1:0] real_disagree = (a_dly_o ^ b_o) | (a_dly_oe ^ b_oe);
  // Pins that follow B at this edge: valid, agreeing, not injected, no
  // forced safe set.
  wire  [N_PINS-1:0] follow = {N_PINS{a_valid && !force_safe}} & ~real_disagree & ~inject_mask;
  // Pins that hold: injected, no forced safe set.
  wire  [N_PINS-1:0] hold = {N_PINS{!force_safe}} & inject_mask;
  wire  [N_PINS-1:0] exp_diff_o = (inject_mask | ((a_dly_o ^ b_o) & {N_PINS{a_valid}}));
  wire  [N_PINS-1:0] exp_diff_oe = (inject_mask | ((a_dly_oe ^ b_oe) & {N_PINS{a_valid}}));
  wire               exp_any = a_valid && ((real_disagree & ~inject_mask) != '0);

  logic              past_valid = 1'b0;
  logic              past_rst;
  logic              past_force;
  logic [N_PINS-1:0] past_follow;
  logic [N_PINS-1:0] past_hold;
  logic [N_PINS-1:0] past_b_o;
  logic [N_PINS-1:0] past_b_oe;
  logic [N_PINS-1:0] past_safe_o;
  logic [N_PINS-1:0] past_safe_oe;
  logic [N_PINS-1:0] past_out_o;
  logic [N_PINS-1:0] past_out_oe;
  logic [N_PINS-1:0] past_exp_diff_o;
  logic [N_PINS-1:0] past_exp_diff_oe;
  logic              past_exp_any;

  always @(posedge clk_sys) begin
    past_valid       <= 1'b1;
    past_rst         <= rst_sys;
    past_force       <= force_safe;
    past_follow      <= follow;
    past_hold        <= hold;
    past_b_o         <= b_o;
    past_b_oe        <= b_oe;
    past_safe_o      <= safe_o;
    past_safe_oe     <= safe_oe;
    past_out_o       <= out_o;
    past_out_oe      <= out_oe;
    past_exp_diff_o  <= exp_diff_o;
    past_exp_diff_oe <= exp_diff_oe;
    past_exp_any     <= exp_any;
  end

  wire checked = past_valid && !past_rst;
  // Pins that take the safe set after this edge for an invalid compare or a
  // disagreement (neither following nor holding).
  wire [N_PINS-1:0] past_to_safe = ~past_follow & ~past_hold;

  always_comb begin
    // The forced safe set: every pin safe after the edge (the fault at or
    // before it), over the injected pin's hold.
    a_forced_safe :
    assert (!(checked && past_force) || (out_o == past_safe_o && out_oe == past_safe_oe));
    // A pin follows B only after an agreeing valid compare.
    a_follow_b :
    assert (!checked || ((out_o & past_follow) == (past_b_o & past_follow) &&
                         (out_oe & past_follow) == (past_b_oe & past_follow)));
    // Disagreeing or invalid: safe.
    a_otherwise_safe :
    assert (!checked || ((out_o & past_to_safe) == (past_safe_o & past_to_safe) &&
                         (out_oe & past_to_safe) == (past_safe_oe & past_to_safe)));
    // The injected pin holds.
    a_inject_holds :
    assert (!checked || ((out_o & past_hold) == (past_out_o & past_hold) &&
                         (out_oe & past_hold) == (past_out_oe & past_hold)));
    // Stage 1.
    a_stage_flags : assert (!checked || (diff_o == past_exp_diff_o && diff_oe == past_exp_diff_oe));
    a_stage_any : assert (!checked || mismatch_any == past_exp_any);
    a_stage_b : assert (!checked || (stage_b_o == past_b_o && stage_b_oe == past_b_oe));
    // rst_sys loads the reset safe set and clears stage 1.
    a_reset :
    assert (!(past_valid && past_rst) || (out_o == RESET_SAFE_O && out_oe == RESET_SAFE_OE &&
                                          !mismatch_any && diff_o == '0 && diff_oe == '0));
  end

endmodule

bind vox_xchk_compare vox_xchk_compare_props #(
    .N_PINS       (N_PINS),
    .RESET_SAFE_O (RESET_SAFE_O),
    .RESET_SAFE_OE(RESET_SAFE_OE)
) u_props (.*);
