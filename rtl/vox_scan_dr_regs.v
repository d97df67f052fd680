// BYPASS (1 bit, captures 0) and IDCODE (32 bits, captures the IDCODE
// parameter) data registers; each captures and shifts only when selected.

module vox_scan_dr_regs #(
    parameter [31:0] IDCODE = 32'h1B5C_A0C3
) (
    input  wire tck,
    input  wire trst_n,
    input  wire tdi,
    input  wire capture_dr,
    input  wire shift_dr,
    input  wire instr_bypass,
    input  wire instr_idcode,
    output wire bypass_so,
    output wire idcode_so
);

  localparam integer IDCODE_LEN = 32;
  localparam BYPASS_CAPTURE_VALUE = 1'b0;

  reg                  bypass_reg;
  reg                  bypass_next;
  reg [IDCODE_LEN-1:0] idcode_reg;
  reg [IDCODE_LEN-1:0] idcode_next;

  always @(*) begin
    bypass_next = bypass_reg;
    if (instr_bypass) begin
      if (capture_dr) begin
        bypass_next = BYPASS_CAPTURE_VALUE;
      end else if (shift_dr) begin
        bypass_next = tdi;
      end
    end
  end

  // Shifts LSB first: bit 0 is nearest TDO, TDI enters at bit 31.
  always @(*) begin
    idcode_next = idcode_reg;
    if (instr_idcode) begin
      if (capture_dr) begin
        idcode_next = IDCODE;
      end else if (shift_dr) begin
        idcode_next = {tdi, idcode_reg[IDCODE_LEN-1:1]};
      end
    end
  end

  // The shift stages are cleared by trst_n as well, so that nothing in the
  // TAP is unknown after reset.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      bypass_reg <= 1'b0;
      idcode_reg <= {IDCODE_LEN{1'b0}};
    end else begin
      bypass_reg <= bypass_next;
      idcode_reg <= idcode_next;
    end
  end

  assign bypass_so = bypass_reg;
  assign idcode_so = idcode_reg[0];

endmodule
