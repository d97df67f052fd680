// Bound checker for vox_xchk_compare: the safe-biased output table (fault,
// self-test hold, invalid compare, disagreement, agreement), the stage-1
// flags, the injected pin flagged and kept out of the counter's view, and the
// reset values.

module vox_xchk_compare_chk #(
    parameter int                N_PINS        = 16,
    parameter logic [N_PINS-1:0] RESET_SAFE_O  = '0,
    parameter logic [N_PINS-1:0] RESET_SAFE_OE = '0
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

  // The comparison as the specification states it, from the unit's inputs:
  // the injected pin is compared against B inverted.
  wire [N_PINS-1:0] real_diff = (a_dly_o ^ b_o) | (a_dly_oe ^ b_oe);
  wire [N_PINS-1:0] other_pins = ~inject_mask;
  wire any_real = a_valid && ((real_diff & other_pins) != '0);
  wire [N_PINS-1:0] pin_safe = force_safe ? '1 : other_pins & ({N_PINS{!a_valid}} | real_diff);
  wire [N_PINS-1:0] pin_hold = force_safe ? '0 : inject_mask;
  wire [N_PINS-1:0] pin_follow = ~pin_safe & ~pin_hold;
  wire [N_PINS-1:0] exp_o = (pin_safe & safe_o) | (pin_hold & out_o) | (pin_follow & b_o);
  wire [N_PINS-1:0] exp_oe = (pin_safe & safe_oe) | (pin_hold & out_oe) | (pin_follow & b_oe);
  wire [N_PINS-1:0] exp_diff_o = ((a_dly_o ^ b_o) & {N_PINS{a_valid}} & other_pins) | inject_mask;
  wire [N_PINS-1:0] exp_diff_oe = ((a_dly_oe ^ b_oe) & {N_PINS{a_valid}} & other_pins) | inject_mask;

  a_output_table :
  assert property (@(posedge clk_sys) !rst_sys |=> out_o == $past(exp_o) && out_oe == $past(exp_oe))
  else $error("compare: out %h/%h, expected %h/%h", out_o, out_oe, $past(exp_o), $past(exp_oe));

  // The safe bias on its own: a disagreeing, not injected pin is safe after
  // the edge that compared it.
  a_disagree_is_safe :
  assert property (@(posedge clk_sys) !rst_sys |=> ((out_o ^ $past(
      safe_o
  )) & $past(
      real_diff & other_pins
  )) == '0 && ((out_oe ^ $past(
      safe_oe
  )) & $past(
      real_diff & other_pins
  )) == '0)
  else $error("compare: a disagreeing pin is not in its safe state");

  a_force_safe_all :
  assert property (@(posedge clk_sys) !rst_sys && force_safe |=> out_o == $past(
      safe_o
  ) && out_oe == $past(
      safe_oe
  ))
  else $error("compare: fault latched but outputs %h/%h not safe", out_o, out_oe);

  a_injected_pin_holds :
  assert property (@(posedge clk_sys) !rst_sys && !force_safe |=> ((out_o ^ $past(
      out_o
  )) & $past(
      inject_mask
  )) == '0 && ((out_oe ^ $past(
      out_oe
  )) & $past(
      inject_mask
  )) == '0)
  else $error("compare: the injected pin's output changed");

  a_stage_one :
  assert property (@(posedge clk_sys) !rst_sys |=> mismatch_any == $past(
      any_real
  ) && diff_o == $past(
      exp_diff_o
  ) && diff_oe == $past(
      exp_diff_oe
  ) && stage_b_o == $past(
      b_o
  ) && stage_b_oe == $past(
      b_oe
  ))
  else $error("compare: stage-1 flops differ from the compare one edge earlier");

  a_inject_one_pin :
  assert property (@(posedge clk_sys) disable iff (rst_sys) $onehot0(inject_mask))
  else $error("compare: more than one pin injected: %h", inject_mask);

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys |=>
      out_o == RESET_SAFE_O && out_oe == RESET_SAFE_OE && !mismatch_any &&
      diff_o == '0 && diff_oe == '0)
  else $error("compare: outputs or stage-1 flops not at their reset values after rst_sys");

endmodule

bind vox_xchk_compare vox_xchk_compare_chk #(
    .N_PINS       (N_PINS),
    .RESET_SAFE_O (RESET_SAFE_O),
    .RESET_SAFE_OE(RESET_SAFE_OE)
) u_compare_chk (.*);
