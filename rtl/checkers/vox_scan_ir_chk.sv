// Bound checker for vox_scan_ir: one-hot decode that agrees with the IR
// latch, IDCODE in Test-Logic-Reset, Capture-IR pattern, shift, and latch
// changes only on a falling edge in Update-IR or Test-Logic-Reset.

module vox_scan_ir_chk #(
    parameter int IR_LEN = 5,
    parameter logic [IR_LEN-1:0] IDCODE_OP = 5'b00001,
    parameter logic [IR_LEN-1:0] SAMPLE_OP = 5'b00010,
    parameter logic [IR_LEN-1:0] EXTEST_OP = 5'b00110
) (
    input logic              tck,
    input logic              trst_n,
    input logic              tdi,
    input logic              tlr,
    input logic              capture_ir,
    input logic              shift_ir,
    input logic              update_ir,
    input logic              ir_so,
    input logic [IR_LEN-1:0] ir_value,
    input logic              instr_bypass,
    input logic              instr_idcode,
    input logic              instr_sample,
    input logic              instr_extest,
    // internal
    input logic [IR_LEN-1:0] shift_reg,
    input logic              guard_tripped_tck
);

  `include "vox_scan_defs.vh"

  // The latch holds a defined value once trst_n has been low or a falling
  // edge has passed in Test-Logic-Reset or Update-IR; before that it is the random
  // power-up state, which the specification does not constrain.
  logic              latch_known = 1'b0;
  // Set by trst_n, cleared by the next edge of that kind with trst_n high:
  // sampled at an edge it says trst_n was low since the previous such edge.
  logic              trst_since_rise = 1'b1;
  logic              trst_since_fall = 1'b1;
  // Values just before the previous edge of each kind.
  logic              capture_before_last_rise;
  logic              shift_before_last_rise;
  logic              tdi_before_last_rise;
  logic              guard_before_last_rise;
  logic [IR_LEN-1:0] stage_before_last_rise;
  logic [IR_LEN-1:0] value_before_last_fall;
  logic              load_before_last_fall;
  logic              tlr_before_last_fall;
  logic [IR_LEN-1:0] stage_before_last_fall;
  logic              fall_seen = 1'b0;
  logic              rise_seen = 1'b0;

  always @(posedge tck or negedge tck or negedge trst_n) begin
    if (!trst_n || (!tck && (tlr || update_ir))) latch_known <= 1'b1;
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) trst_since_rise <= 1'b1;
    else trst_since_rise <= 1'b0;
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) trst_since_fall <= 1'b1;
    else trst_since_fall <= 1'b0;
  end

  always @(posedge tck) begin
    rise_seen <= 1'b1;
    capture_before_last_rise <= capture_ir;
    shift_before_last_rise <= shift_ir;
    tdi_before_last_rise <= tdi;
    guard_before_last_rise <= guard_tripped_tck;
    stage_before_last_rise <= shift_reg;
  end

  always @(negedge tck) begin
    fall_seen <= 1'b1;
    value_before_last_fall <= ir_value;
    load_before_last_fall <= update_ir || tlr;
    tlr_before_last_fall <= tlr;
    stage_before_last_fall <= shift_reg;
  end

  a_instr_onehot_rise :
  assert property (@(posedge tck) latch_known |-> $onehot(
      {instr_bypass, instr_idcode, instr_sample, instr_extest}
  ))
  else
    $error(
        "ir: instruction flags not one-hot: bypass=%0b idcode=%0b sample=%0b extest=%0b",
        instr_bypass,
        instr_idcode,
        instr_sample,
        instr_extest
    );

  a_instr_onehot_fall :
  assert property (@(negedge tck) latch_known |-> $onehot(
      {instr_bypass, instr_idcode, instr_sample, instr_extest}
  ))
  else
    $error(
        "ir: instruction flags not one-hot: bypass=%0b idcode=%0b sample=%0b extest=%0b",
        instr_bypass,
        instr_idcode,
        instr_sample,
        instr_extest
    );

  a_instr_matches_value :
  assert property (@(posedge tck) latch_known |->
      instr_idcode == (ir_value == IDCODE_OP) && instr_sample == (ir_value == SAMPLE_OP) &&
      instr_extest == (ir_value == EXTEST_OP) &&
      instr_bypass == !(ir_value == IDCODE_OP || ir_value == SAMPLE_OP || ir_value == EXTEST_OP))
  else
    $error(
        "ir: flags bypass=%0b idcode=%0b sample=%0b extest=%0b disagree with ir_value=%b",
        instr_bypass,
        instr_idcode,
        instr_sample,
        instr_extest,
        ir_value
    );

  // tlr is set on a rising edge; the falling edge that follows loads IDCODE,
  // so every later rising edge in Test-Logic-Reset sees it.
  a_idcode_in_reset_rise :
  assert property (@(posedge tck) latch_known && tlr |-> instr_idcode && ir_value == IDCODE_OP)
  else $error("ir: Test-Logic-Reset but ir_value=%b instr_idcode=%0b", ir_value, instr_idcode);

  a_idcode_in_reset_fall :
  assert property (@(negedge tck) fall_seen && tlr_before_last_fall |->
      instr_idcode && ir_value == IDCODE_OP)
  else
    $error(
        "ir: falling edge in Test-Logic-Reset left ir_value=%b instr_idcode=%0b",
        ir_value,
        instr_idcode
    );

  a_idcode_while_trst :
  assert property (@(posedge tck) !trst_n |-> instr_idcode && ir_value == IDCODE_OP)
  else $error("ir: trst_n low but ir_value=%b instr_idcode=%0b", ir_value, instr_idcode);

  a_capture_pattern :
  assert property (@(posedge tck) disable iff (!trst_n)
      rise_seen && !trst_since_rise && capture_before_last_rise |->
      shift_reg[1:0] == 2'b01 && shift_reg[CAPTURE_IR_STATUS_BIT] == guard_before_last_rise &&
      (shift_reg >> (CAPTURE_IR_STATUS_BIT + 1)) == '0)
  else $error("ir: Capture-IR loaded %b (guard status %0b)", shift_reg, guard_before_last_rise);

  a_shift_toward_tdo :
  assert property (@(posedge tck) disable iff (!trst_n)
      rise_seen && !trst_since_rise && shift_before_last_rise |->
      shift_reg == {tdi_before_last_rise, stage_before_last_rise[IR_LEN-1:1]})
  else
    $error(
        "ir: Shift-IR gave %b from %b with tdi=%0b",
        shift_reg,
        stage_before_last_rise,
        tdi_before_last_rise
    );

  a_ir_so_is_bit0 :
  assert property (@(posedge tck) ir_so == shift_reg[0])
  else $error("ir: ir_so=%0b but shift stage bit 0=%0b", ir_so, shift_reg[0]);

  // A change seen between two falling edges must come from the earlier
  // edge in Update-IR or Test-Logic-Reset, or from trst_n.
  a_latch_changes_on_load :
  assert property (@(negedge tck) disable iff (!trst_n)
      latch_known && fall_seen && !trst_since_fall && ir_value != value_before_last_fall |->
      load_before_last_fall)
  else
    $error(
        "ir: ir_value changed %b -> %b outside Update-IR and Test-Logic-Reset",
        value_before_last_fall,
        ir_value
    );

  // A falling edge in Update-IR (outside Test-Logic-Reset) loads the shift
  // stage it sees into the latch.
  a_update_loads_stage :
  assert property (@(negedge tck) disable iff (!trst_n)
      fall_seen && !trst_since_fall && load_before_last_fall && !tlr_before_last_fall |->
      ir_value == stage_before_last_fall)
  else $error("ir: Update-IR loaded %b, the shift stage was %b", ir_value, stage_before_last_fall);

endmodule

bind vox_scan_ir vox_scan_ir_chk #(
    .IR_LEN   (IR_LEN),
    .IDCODE_OP(IDCODE_OP),
    .SAMPLE_OP(SAMPLE_OP),
    .EXTEST_OP(EXTEST_OP)
) u_ir_chk (.*);
