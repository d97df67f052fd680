// Instruction register: IR_LEN-bit shift stage on the tck rising edge, and the
// IR latch with its one-hot instruction decode on the tck falling edge.

module vox_scan_ir #(
    parameter integer IR_LEN = 5,
    parameter [IR_LEN-1:0] IDCODE_OP = {{(IR_LEN - 1) {1'b0}}, 1'b1},
    parameter [IR_LEN-1:0] SAMPLE_OP = {{(IR_LEN - 2) {1'b0}}, 2'b10},
    parameter [IR_LEN-1:0] EXTEST_OP = {{(IR_LEN - 3) {1'b0}}, 3'b110}
) (
    input  wire              tck,
    input  wire              trst_n,
    input  wire              tdi,
    input  wire              tlr,
    input  wire              capture_ir,
    input  wire              shift_ir,
    input  wire              update_ir,
    input  wire              guard_tripped,
    output wire              ir_so,
    output wire [IR_LEN-1:0] ir_value,
    output wire              instr_bypass,
    output wire              instr_idcode,
    output wire              instr_sample,
    output wire              instr_extest
);

  `include "vox_scan_defs.vh"

  localparam [IR_LEN-1:0] BYPASS_OP = {IR_LEN{1'b1}};
  // Capture-IR pattern without the status bit: 1 in bit 0, 0 above it.
  localparam [IR_LEN-1:0] CAPTURE_IR_FIXED = {{(IR_LEN - 1) {1'b0}}, 1'b1};

  // The decode is one-hot only for distinct, non-bypass opcodes and the
  // capture pattern needs bit 2, so the unit refuses to elaborate otherwise.
  generate
    if (IR_LEN < 3 || IR_LEN > 20) begin : g_bad_ir_len
      vox_scan_param_error_ir_len_must_be_3_to_20 u_param_error ();
    end
    if (IDCODE_OP == SAMPLE_OP || IDCODE_OP == EXTEST_OP || SAMPLE_OP == EXTEST_OP)
    begin : g_opcode_clash
      vox_scan_param_error_opcodes_must_be_distinct u_param_error ();
    end
    if (IDCODE_OP == BYPASS_OP || SAMPLE_OP == BYPASS_OP || EXTEST_OP == BYPASS_OP)
    begin : g_opcode_bypass
      vox_scan_param_error_opcode_must_not_be_all_ones u_param_error ();
    end
  endgenerate

  wire              guard_tripped_tck;
  reg  [IR_LEN-1:0] capture_value;
  reg  [IR_LEN-1:0] shift_reg;
  reg  [IR_LEN-1:0] shift_next;
  reg  [IR_LEN-1:0] ir_value_reg;
  reg               instr_bypass_reg;
  reg               instr_idcode_reg;
  reg               instr_sample_reg;
  reg               instr_extest_reg;
  wire              decode_idcode;
  wire              decode_sample;
  wire              decode_extest;
  wire              decode_bypass;

  // guard_tripped is a clk_sys level; it is read only in Capture-IR.
  vox_sync_bit #(
      .STAGES(2)
  ) u_guard_tripped_sync (
      .clk(tck),
      .d  (guard_tripped),
      .q  (guard_tripped_tck)
  );

  always @(*) begin
    capture_value                        = CAPTURE_IR_FIXED;
    capture_value[CAPTURE_IR_STATUS_BIT] = guard_tripped_tck;
  end

  always @(*) begin
    if (capture_ir) begin
      shift_next = capture_value;
    end else if (shift_ir) begin
      shift_next = {tdi, shift_reg[IR_LEN-1:1]};
    end else begin
      shift_next = shift_reg;
    end
  end

  // The shift stage is cleared by trst_n as well, so that nothing in the TAP
  // is unknown after reset.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      shift_reg <= {IR_LEN{1'b0}};
    end else begin
      shift_reg <= shift_next;
    end
  end

  // Every opcode other than the three named ones, all ones included, is
  // BYPASS.
  assign decode_idcode = (shift_reg == IDCODE_OP);
  assign decode_sample = (shift_reg == SAMPLE_OP);
  assign decode_extest = (shift_reg == EXTEST_OP);
  assign decode_bypass = ~(decode_idcode | decode_sample | decode_extest);

  // The latch and its decode load together on the falling edge, so that the
  // pad mux and the crossings into clk_sys only ever see flop outputs.
  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_value_reg     <= IDCODE_OP;
      instr_bypass_reg <= 1'b0;
      instr_idcode_reg <= 1'b1;
      instr_sample_reg <= 1'b0;
      instr_extest_reg <= 1'b0;
    end else if (tlr) begin
      ir_value_reg     <= IDCODE_OP;
      instr_bypass_reg <= 1'b0;
      instr_idcode_reg <= 1'b1;
      instr_sample_reg <= 1'b0;
      instr_extest_reg <= 1'b0;
    end else if (update_ir) begin
      ir_value_reg     <= shift_reg;
      instr_bypass_reg <= decode_bypass;
      instr_idcode_reg <= decode_idcode;
      instr_sample_reg <= decode_sample;
      instr_extest_reg <= decode_extest;
    end
  end

  assign ir_so        = shift_reg[0];
  assign ir_value     = ir_value_reg;
  assign instr_bypass = instr_bypass_reg;
  assign instr_idcode = instr_idcode_reg;
  assign instr_sample = instr_sample_reg;
  assign instr_extest = instr_extest_reg;

endmodule
