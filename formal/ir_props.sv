// Proof harness for vox_scan_ir: one-hot decode that agrees with the IR
// latch, every other opcode selecting BYPASS, IDCODE after trst_n and in
// Test-Logic-Reset, and the latch loading only in Update-IR.

module vox_scan_ir_props #(
    parameter int IR_LEN = 5,
    parameter logic [IR_LEN-1:0] IDCODE_OP = 5'b00001,
    parameter logic [IR_LEN-1:0] SAMPLE_OP = 5'b00010,
    parameter logic [IR_LEN-1:0] EXTEST_OP = 5'b00110
) (
    input logic              tck,
    input logic              trst_n,
    input logic              tlr,
    input logic              update_ir,
    input logic [IR_LEN-1:0] ir_value,
    input logic              instr_bypass,
    input logic              instr_idcode,
    input logic              instr_sample,
    input logic              instr_extest,
    input logic [IR_LEN-1:0] shift_reg
);

  wire named_opcode = (ir_value == IDCODE_OP) || (ir_value == SAMPLE_OP) || (ir_value == EXTEST_OP);
  wire [2:0] flags_set = 3'(instr_bypass) + 3'(instr_idcode) + 3'(instr_sample) + 3'(instr_extest);
  wire holds_idcode = (ir_value == IDCODE_OP) && instr_idcode && !instr_bypass && !instr_sample &&
      !instr_extest;

  // Falling-edge bookkeeping, each flop set by trst_n like the latch. The
  // latch is defined once trst_n or a falling edge in Test-Logic-Reset or
  // Update-IR has loaded it; before that it is the power-up value.
  logic latch_loaded = 1'b0;
  // IDCODE is due after trst_n and after a falling edge that saw tlr.
  logic idcode_due = 1'b0;
  // The last falling edge was in Update-IR (not Test-Logic-Reset), with no
  // trst_n since, and the shift stage it saw.
  logic update_at_fall = 1'b0;
  logic [IR_LEN-1:0] stage_at_fall;

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      latch_loaded   <= 1'b1;
      idcode_due     <= 1'b1;
      update_at_fall <= 1'b0;
    end else begin
      if (tlr || update_ir) latch_loaded <= 1'b1;
      idcode_due     <= tlr;
      update_at_fall <= update_ir && !tlr;
    end
  end

  always @(negedge tck) stage_at_fall <= shift_reg;

  always_comb begin
    a_decode_onehot : assert (!latch_loaded || flags_set == 3'd1);
    // Each flag is its opcode's decode; everything else, all ones included,
    // is BYPASS.
    a_decode_matches_latch :
    assert (!latch_loaded || (instr_idcode == (ir_value == IDCODE_OP) &&
            instr_sample == (ir_value == SAMPLE_OP) && instr_extest == (ir_value == EXTEST_OP) &&
            instr_bypass == !named_opcode));
    a_idcode_under_trst : assert (trst_n || holds_idcode);
    a_idcode_after_reset : assert (!idcode_due || holds_idcode);
    a_update_loads_stage : assert (!update_at_fall || ir_value == stage_at_fall);
  end

endmodule

bind vox_scan_ir vox_scan_ir_props #(
    .IR_LEN   (IR_LEN),
    .IDCODE_OP(IDCODE_OP),
    .SAMPLE_OP(SAMPLE_OP),
    .EXTEST_OP(EXTEST_OP)
) u_props (.*);
