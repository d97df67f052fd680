// TDO retiming: selects the serial output of the IR or the selected data
// register and retimes it and its enable on the tck falling edge.

module vox_scan_tdo (
    input  wire tck,
    input  wire trst_n,
    input  wire shift_ir,
    input  wire shift_dr,
    input  wire instr_idcode,
    input  wire instr_sample,
    input  wire instr_extest,
    input  wire ir_so,
    input  wire bypass_so,
    input  wire idcode_so,
    input  wire bsr_so,
    input  wire guard_override,
    output wire tdo,
    output wire tdo_oe
);

  reg  tdo_reg;
  reg  tdo_next;
  reg  tdo_oe_reg;
  wire tdo_oe_next = shift_ir | shift_dr;

  // BYPASS is the data register of every instruction other than IDCODE,
  // SAMPLE/PRELOAD and EXTEST.
  always @(*) begin
    if (shift_ir) begin
      tdo_next = ir_so;
    end else if (instr_idcode) begin
      tdo_next = idcode_so;
    end else if (instr_sample || instr_extest) begin
      tdo_next = bsr_so;
    end else begin
      tdo_next = bypass_so;
    end
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_reg    <= 1'b0;
      tdo_oe_reg <= 1'b0;
    end else begin
      tdo_reg    <= tdo_next;
      tdo_oe_reg <= tdo_oe_next;
    end
  end

  assign tdo    = tdo_reg;
  // guard_override is a clk_sys flop: it gates the enable at the output only
  // and is never sampled by a TCK flop, so it needs no synchronizer.
  assign tdo_oe = tdo_oe_reg & ~guard_override;

endmodule
