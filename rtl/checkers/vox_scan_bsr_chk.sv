// Bound checker for vox_scan_bsr: update latches clear under trst_n and in
// Test-Logic-Reset, change only on a falling edge in Update-DR, and the shift
// stages capture, shift and hold as the cell map says.

module vox_scan_bsr_chk #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4,
    localparam int CELLS_PER_BIDIR = 3
) (
    input logic                                      tck,
    input logic                                      trst_n,
    input logic                                      tdi,
    input logic                                      tlr,
    input logic                                      capture_dr,
    input logic                                      shift_dr,
    input logic                                      update_dr,
    input logic                                      instr_sample,
    input logic                                      instr_extest,
    input logic [                       N_BIDIR-1:0] core_o,
    input logic [                       N_BIDIR-1:0] core_oe,
    input logic [                  N_BIDIR+N_IN-1:0] pad_i,
    input logic                                      bsr_so,
    input logic [                       N_BIDIR-1:0] upd_o,
    input logic [                       N_BIDIR-1:0] upd_oe,
    // internal
    input logic [(CELLS_PER_BIDIR*N_BIDIR+N_IN)-1:0] shift_reg
);

  localparam int OUTPUT_CELL = 0;
  localparam int CONTROL_CELL = 1;
  localparam int INPUT_CELL = 2;
  localparam int FIRST_INPUT_ONLY_CELL = CELLS_PER_BIDIR * N_BIDIR;
  localparam int N_CELLS = FIRST_INPUT_ONLY_CELL + N_IN;

  // Cell map of the specification: per bidirectional pin p, output cell 3p,
  // control cell 3p+1, input cell 3p+2; input pin j at 3*N_BIDIR+j.
  function automatic logic [N_CELLS-1:0] expected_capture(input logic [N_BIDIR-1:0] out_data,
                                                          input logic [N_BIDIR-1:0] out_enable,
                                                          input logic [N_BIDIR+N_IN-1:0] pins);
    logic [N_CELLS-1:0] cells;
    for (int pin = 0; pin < N_BIDIR; pin++) begin
      cells[CELLS_PER_BIDIR*pin+OUTPUT_CELL]  = out_data[pin];
      cells[CELLS_PER_BIDIR*pin+CONTROL_CELL] = out_enable[pin];
      cells[CELLS_PER_BIDIR*pin+INPUT_CELL]   = pins[pin];
    end
    for (int pin = 0; pin < N_IN; pin++) begin
      cells[FIRST_INPUT_ONLY_CELL+pin] = pins[N_BIDIR+pin];
    end
    return cells;
  endfunction

  function automatic logic [N_BIDIR-1:0] output_cells_of(input logic [N_CELLS-1:0] cells);
    logic [N_BIDIR-1:0] bits;
    for (int pin = 0; pin < N_BIDIR; pin++) bits[pin] = cells[CELLS_PER_BIDIR*pin+OUTPUT_CELL];
    return bits;
  endfunction

  function automatic logic [N_BIDIR-1:0] control_cells_of(input logic [N_CELLS-1:0] cells);
    logic [N_BIDIR-1:0] bits;
    for (int pin = 0; pin < N_BIDIR; pin++) bits[pin] = cells[CELLS_PER_BIDIR*pin+CONTROL_CELL];
    return bits;
  endfunction

  wire                  selected = instr_sample || instr_extest;

  // Set by trst_n, cleared by the next edge of that kind with trst_n high:
  // sampled at an edge it says trst_n was low since the previous such edge.
  logic                 trst_since_rise = 1'b1;
  logic                 trst_since_fall = 1'b1;
  logic                 rise_seen = 1'b0;
  logic                 fall_seen = 1'b0;
  // Values just before the previous edge of each kind.
  logic [  N_CELLS-1:0] stage_before_last_rise;
  logic [  N_CELLS-1:0] capture_value_before_last_rise;
  logic                 tdi_before_last_rise;
  logic                 capture_before_last_rise;
  logic                 shift_before_last_rise;
  logic                 selected_before_last_rise;
  logic [2*N_BIDIR-1:0] latches_before_last_rise;
  logic [2*N_BIDIR-1:0] latches_before_last_fall;
  logic [  N_CELLS-1:0] stage_before_last_fall;
  logic                 update_before_last_fall;
  logic                 tlr_before_last_fall;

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
    stage_before_last_rise <= shift_reg;
    capture_value_before_last_rise <= expected_capture(core_o, core_oe, pad_i);
    tdi_before_last_rise <= tdi;
    capture_before_last_rise <= capture_dr;
    shift_before_last_rise <= shift_dr;
    selected_before_last_rise <= selected;
    latches_before_last_rise <= {upd_oe, upd_o};
  end

  always @(negedge tck) begin
    fall_seen <= 1'b1;
    latches_before_last_fall <= {upd_oe, upd_o};
    stage_before_last_fall <= shift_reg;
    update_before_last_fall <= update_dr && selected;
    tlr_before_last_fall <= tlr;
  end

  a_latches_clear_while_trst_rise :
  assert property (@(posedge tck) !trst_n |-> upd_o == '0 && upd_oe == '0)
  else $error("bsr: trst_n low but upd_o=%h upd_oe=%h", upd_o, upd_oe);

  a_latches_clear_while_trst_fall :
  assert property (@(negedge tck) !trst_n |-> upd_o == '0 && upd_oe == '0)
  else $error("bsr: trst_n low but upd_o=%h upd_oe=%h", upd_o, upd_oe);

  // Sampled just before trst_n releases: holds whether or not tck ran.
  a_latches_clear_at_trst_release :
  assert property (@(posedge trst_n) upd_o == '0 && upd_oe == '0)
  else $error("bsr: trst_n released with upd_o=%h upd_oe=%h", upd_o, upd_oe);

  a_latches_clear_in_reset :
  assert property (@(negedge tck) fall_seen && tlr_before_last_fall |-> upd_o == '0 && upd_oe == '0)
  else $error("bsr: falling edge in Test-Logic-Reset left upd_o=%h upd_oe=%h", upd_o, upd_oe);

  // A change between two falling edges must come from the earlier edge in
  // Update-DR (SAMPLE or EXTEST) or Test-Logic-Reset, or from trst_n.
  a_latches_change_only_in_update :
  assert property (@(negedge tck) disable iff (!trst_n)
      fall_seen && !trst_since_fall && {upd_oe, upd_o} != latches_before_last_fall |->
      update_before_last_fall || tlr_before_last_fall)
  else
    $error(
        "bsr: update latches changed %h -> %h outside Update-DR and Test-Logic-Reset",
        latches_before_last_fall,
        {
          upd_oe, upd_o
        }
    );

  // Nothing but a falling edge (or trst_n) may move them: they are the same
  // at a falling edge as just before the rising edge before it.
  a_latches_hold_across_rise :
  assert property (@(negedge tck) disable iff (!trst_n)
      rise_seen && !trst_since_rise |-> {upd_oe, upd_o} == latches_before_last_rise)
  else
    $error(
        "bsr: update latches changed %h -> %h away from a falling edge",
        latches_before_last_rise,
        {
          upd_oe, upd_o
        }
    );

  a_latches_load_from_cells :
  assert property (@(negedge tck) disable iff (!trst_n)
      fall_seen && !trst_since_fall && update_before_last_fall && !tlr_before_last_fall |->
      upd_o == output_cells_of(
      stage_before_last_fall
  ) && upd_oe == control_cells_of(
      stage_before_last_fall
  ))
  else
    $error(
        "bsr: Update-DR loaded upd_o=%h upd_oe=%h from cells %h",
        upd_o,
        upd_oe,
        stage_before_last_fall
    );

  a_capture :
  assert property (@(posedge tck) disable iff (!trst_n)
      rise_seen && !trst_since_rise && selected_before_last_rise && capture_before_last_rise |->
      shift_reg == capture_value_before_last_rise)
  else
    $error(
        "bsr: Capture-DR loaded %h, cell map gives %h", shift_reg, capture_value_before_last_rise
    );

  a_shift_toward_tdo :
  assert property (@(posedge tck) disable iff (!trst_n)
      rise_seen && !trst_since_rise && selected_before_last_rise && shift_before_last_rise |->
      shift_reg == {tdi_before_last_rise, stage_before_last_rise[N_CELLS-1:1]})
  else
    $error(
        "bsr: Shift-DR gave %h from %h with tdi=%0b",
        shift_reg,
        stage_before_last_rise,
        tdi_before_last_rise
    );

  a_hold_when_not_selected :
  assert property (@(posedge tck) disable iff (!trst_n)
      rise_seen && !trst_since_rise && !selected_before_last_rise |->
      shift_reg == stage_before_last_rise)
  else
    $error(
        "bsr: cells changed %h -> %h without SAMPLE or EXTEST", stage_before_last_rise, shift_reg
    );

  a_bsr_so_is_cell0 :
  assert property (@(posedge tck) bsr_so == shift_reg[0])
  else $error("bsr: bsr_so=%0b but cell 0=%0b", bsr_so, shift_reg[0]);

endmodule

bind vox_scan_bsr vox_scan_bsr_chk #(
    .N_BIDIR(N_BIDIR),
    .N_IN   (N_IN)
) u_bsr_chk (.*);
