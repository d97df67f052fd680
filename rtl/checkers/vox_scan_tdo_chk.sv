// Bound checker for vox_scan_tdo: tdo_oe only after a falling edge in
// Shift-IR or Shift-DR and never under the override, TDO retimed from the
// selected serial output, both 0 under trst_n.

module vox_scan_tdo_chk (
    input logic tck,
    input logic trst_n,
    input logic shift_ir,
    input logic shift_dr,
    input logic instr_idcode,
    input logic instr_sample,
    input logic instr_extest,
    input logic ir_so,
    input logic bypass_so,
    input logic idcode_so,
    input logic bsr_so,
    input logic guard_override,
    input logic tdo,
    input logic tdo_oe
);

  // Serial output the specification selects: the IR in Shift-IR, else the
  // data register of the active instruction (BYPASS for all others).
  wire  selected_so = shift_ir ? ir_so :
      instr_idcode ? idcode_so : (instr_sample || instr_extest) ? bsr_so : bypass_so;

  // tdo and tdo_oe are defined once trst_n has been low or a falling edge
  // has retimed them; before that they hold the random power-up state.
  logic outputs_known = 1'b0;
  // Set by trst_n, cleared by the next falling edge with trst_n high:
  // sampled at a falling edge it says trst_n was low since the previous one.
  logic trst_since_fall = 1'b1;
  logic fall_seen = 1'b0;
  // Values just before the previous falling edge.
  logic shifting_before_last_fall;
  logic selected_so_before_last_fall;

  always @(negedge tck or negedge trst_n) begin
    outputs_known <= 1'b1;
    if (!trst_n) trst_since_fall <= 1'b1;
    else trst_since_fall <= 1'b0;
  end

  always @(negedge tck) begin
    fall_seen <= 1'b1;
    shifting_before_last_fall <= shift_ir || shift_dr;
    selected_so_before_last_fall <= selected_so;
  end

  // The state changes only on rising edges, so the state seen at a rising
  // edge is the one the falling edge before it sampled.
  a_tdo_oe_only_in_shift_rise :
  assert property (@(posedge tck) outputs_known && tdo_oe |-> shift_ir || shift_dr)
  else $error("tdo: tdo_oe high outside Shift-IR/Shift-DR");

  a_tdo_oe_only_in_shift_fall :
  assert property (@(negedge tck) outputs_known && fall_seen && tdo_oe |->
      shifting_before_last_fall)
  else $error("tdo: tdo_oe high but the last falling edge was outside Shift-IR/Shift-DR");

  a_tdo_oe_in_shift :
  assert property (@(negedge tck) disable iff (!trst_n)
      fall_seen && !trst_since_fall && shifting_before_last_fall && !guard_override |-> tdo_oe)
  else $error("tdo: tdo_oe low after a falling edge in Shift-IR/Shift-DR without override");

  a_no_tdo_oe_under_override_rise :
  assert property (@(posedge tck) guard_override |-> !tdo_oe)
  else $error("tdo: tdo_oe high while guard_override");

  a_no_tdo_oe_under_override_fall :
  assert property (@(negedge tck) guard_override |-> !tdo_oe)
  else $error("tdo: tdo_oe high while guard_override");

  a_tdo_retimed :
  assert property (@(negedge tck) disable iff (!trst_n)
      fall_seen && !trst_since_fall |-> tdo == selected_so_before_last_fall)
  else
    $error(
        "tdo: tdo=%0b, selected serial output at the last falling edge was %0b",
        tdo,
        selected_so_before_last_fall
    );

  a_outputs_low_while_trst :
  assert property (@(posedge tck) !trst_n |-> !tdo && !tdo_oe)
  else $error("tdo: trst_n low but tdo=%0b tdo_oe=%0b", tdo, tdo_oe);

  a_outputs_low_at_trst_release :
  assert property (@(posedge trst_n) !tdo && !tdo_oe)
  else $error("tdo: trst_n released with tdo=%0b tdo_oe=%0b", tdo, tdo_oe);

endmodule

bind vox_scan_tdo vox_scan_tdo_chk u_tdo_chk (.*);
