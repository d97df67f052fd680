// Bound checker for vox_scan_dr_regs: BYPASS captures 0 and IDCODE captures
// the parameter in Capture-DR, each shifts toward TDO only when selected and
// holds otherwise.

module vox_scan_dr_regs_chk #(
    parameter logic [31:0] IDCODE = 32'h1B5C_A0C3
) (
    input logic        tck,
    input logic        trst_n,
    input logic        tdi,
    input logic        capture_dr,
    input logic        shift_dr,
    input logic        instr_bypass,
    input logic        instr_idcode,
    input logic        bypass_so,
    input logic [31:0] idcode_reg
);

  // Set by trst_n, cleared by the next rising edge: sampled at a rising edge
  // it says trst_n cleared the shift stages since the previous one.
  logic trst_since_rise = 1'b1;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) trst_since_rise <= 1'b1;
    else trst_since_rise <= 1'b0;
  end

  // Each consequent is excused when trst_n cleared the stages in between.
  a_bypass_captures_zero :
  assert property (@(posedge tck) disable iff (!trst_n)
      instr_bypass && capture_dr |=> trst_since_rise || !bypass_so)
  else $error("dr_regs: BYPASS did not capture 0");

  a_bypass_shifts_tdi :
  assert property (@(posedge tck) disable iff (!trst_n)
      instr_bypass && !capture_dr && shift_dr |=> trst_since_rise || bypass_so == $past(
      tdi
  ))
  else $error("dr_regs: BYPASS did not shift tdi");

  a_idcode_captures_parameter :
  assert property (@(posedge tck) disable iff (!trst_n)
      instr_idcode && capture_dr |=> trst_since_rise || idcode_reg == IDCODE)
  else $error("dr_regs: IDCODE captured %h, expected %h", idcode_reg, IDCODE);

  a_idcode_shifts_toward_tdo :
  assert property (@(posedge tck) disable iff (!trst_n)
      instr_idcode && !capture_dr && shift_dr |=>
      trst_since_rise || idcode_reg == {$past(
      tdi
  ), $past(
      idcode_reg[31:1]
  )})
  else $error("dr_regs: IDCODE did not shift toward TDO");

  a_bypass_holds_unselected :
  assert property (@(posedge tck) disable iff (!trst_n)
      !instr_bypass |=> trst_since_rise || $stable(
      bypass_so
  ))
  else $error("dr_regs: BYPASS changed while not selected");

  a_idcode_holds_unselected :
  assert property (@(posedge tck) disable iff (!trst_n)
      !instr_idcode |=> trst_since_rise || $stable(
      idcode_reg
  ))
  else $error("dr_regs: IDCODE changed while not selected");

endmodule

bind vox_scan_dr_regs vox_scan_dr_regs_chk #(.IDCODE(IDCODE)) u_vox_scan_dr_regs_chk (.*);
