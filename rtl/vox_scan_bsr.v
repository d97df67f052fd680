// Boundary-scan register: an output (BC_1), control (BC_1) and input (BC_4)
// cell per bidirectional pin, an input cell per input pin, and the update
// latches of the output and control cells on the tck falling edge.

module vox_scan_bsr #(
    parameter integer N_BIDIR = 16,
    parameter integer N_IN = 4
) (
    input  wire                    tck,
    input  wire                    trst_n,
    input  wire                    tdi,
    input  wire                    tlr,
    input  wire                    capture_dr,
    input  wire                    shift_dr,
    input  wire                    update_dr,
    input  wire                    instr_sample,
    input  wire                    instr_extest,
    input  wire [     N_BIDIR-1:0] core_o,
    input  wire [     N_BIDIR-1:0] core_oe,
    input  wire [N_BIDIR+N_IN-1:0] pad_i,
    output wire                    bsr_so,
    output wire [     N_BIDIR-1:0] upd_o,
    output wire [     N_BIDIR-1:0] upd_oe
);

  // Cell order per bidirectional pin, counted from TDO: output, control,
  // input. Input-only pins follow all bidirectional pins.
  localparam integer CELLS_PER_BIDIR = 3;
  localparam integer OUTPUT_CELL = 0;
  localparam integer CONTROL_CELL = 1;
  localparam integer INPUT_CELL = 2;
  localparam integer FIRST_INPUT_ONLY_CELL = CELLS_PER_BIDIR * N_BIDIR;
  localparam integer N_CELLS = FIRST_INPUT_ONLY_CELL + N_IN;

  wire               bsr_selected = instr_sample | instr_extest;
  wire [N_CELLS-1:0] capture_value;
  wire [N_BIDIR-1:0] output_cells;
  wire [N_BIDIR-1:0] control_cells;
  reg  [N_CELLS-1:0] shift_reg;
  reg  [N_CELLS-1:0] shift_next;
  reg  [N_BIDIR-1:0] upd_o_reg;
  reg  [N_BIDIR-1:0] upd_oe_reg;

  genvar pin;
  generate
    for (pin = 0; pin < N_BIDIR; pin = pin + 1) begin : g_bidir_cells
      assign capture_value[CELLS_PER_BIDIR*pin+OUTPUT_CELL] = core_o[pin];
      assign capture_value[CELLS_PER_BIDIR*pin+CONTROL_CELL] = core_oe[pin];
      assign capture_value[CELLS_PER_BIDIR*pin+INPUT_CELL] = pad_i[pin];
      assign output_cells[pin] = shift_reg[CELLS_PER_BIDIR*pin+OUTPUT_CELL];
      assign control_cells[pin] = shift_reg[CELLS_PER_BIDIR*pin+CONTROL_CELL];
    end
    for (pin = 0; pin < N_IN; pin = pin + 1) begin : g_input_cells
      assign capture_value[FIRST_INPUT_ONLY_CELL+pin] = pad_i[N_BIDIR+pin];
    end
  endgenerate

  // Cell 0 is nearest TDO; TDI enters at the highest cell.
  always @(*) begin
    shift_next = shift_reg;
    if (bsr_selected) begin
      if (capture_dr) begin
        shift_next = capture_value;
      end else if (shift_dr) begin
        shift_next = {tdi, shift_reg[N_CELLS-1:1]};
      end
    end
  end

  // The shift stages are cleared by trst_n as well, so that nothing in the
  // TAP is unknown after reset.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      shift_reg <= {N_CELLS{1'b0}};
    end else begin
      shift_reg <= shift_next;
    end
  end

  // Update latches clear to 0 (control cells disabled) on trst_n and in
  // Test-Logic-Reset; they load only in Update-DR under SAMPLE or EXTEST.
  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      upd_o_reg  <= {N_BIDIR{1'b0}};
      upd_oe_reg <= {N_BIDIR{1'b0}};
    end else if (tlr) begin
      upd_o_reg  <= {N_BIDIR{1'b0}};
      upd_oe_reg <= {N_BIDIR{1'b0}};
    end else if (update_dr && bsr_selected) begin
      upd_o_reg  <= output_cells;
      upd_oe_reg <= control_cells;
    end
  end

  assign bsr_so = shift_reg[0];
  assign upd_o  = upd_o_reg;
  assign upd_oe = upd_oe_reg;

endmodule
