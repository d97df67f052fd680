// Unit test of vox_scan_bsr driven as the TAP and IR drive it: cell map,
// capture, shift and falling-edge update under SAMPLE and EXTEST, hold under
// other instructions, clears on Test-Logic-Reset and trst_n, at three sizes.

module tb_bsr_core #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4,
    parameter int TCK_HALF = 50,
    parameter NAME = "bsr"
) (
    output bit done,
    output int errors
);
  import tck_tb_pkg::*;

  localparam int N_CELLS = 3 * N_BIDIR + N_IN;
  localparam int N_PADS = N_BIDIR + N_IN;
  localparam int IR_SCAN_BITS = 5;
  localparam int MAX_SCAN = 512;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 80000;
  localparam int MAX_FAIL_LINES = 40;

  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic [N_BIDIR-1:0] core_o = '0;
  logic [N_BIDIR-1:0] core_oe = '0;
  logic [N_PADS-1:0] pad_i = '0;

  wire bsr_so;
  wire [N_BIDIR-1:0] upd_o;
  wire [N_BIDIR-1:0] upd_oe;

  // TAP and IR as the testbench models them.
  logic [3:0] tap_state = TAP_RESET;
  instr_e instr = INSTR_IDCODE;
  instr_e pending_instr = INSTR_IDCODE;
  bit mask_capture = 1'b0;  // unit-level only: shift without a capture first
  wire tlr = (tap_state == TAP_RESET);
  wire capture_dr = (tap_state == TAP_CAPTURE_DR) && !mask_capture;
  wire shift_dr = (tap_state == TAP_SHIFT_DR);
  wire update_dr = (tap_state == TAP_UPDATE_DR);
  wire instr_sample = (instr == INSTR_SAMPLE);
  wire instr_extest = (instr == INSTR_EXTEST);
  wire bsr_selected = instr_sample || instr_extest;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) tap_state <= TAP_RESET;
    else tap_state <= tap_next(tap_state, tms);
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) instr <= INSTR_IDCODE;
    else if (tap_state == TAP_RESET) instr <= INSTR_IDCODE;
    else if (tap_state == TAP_UPDATE_IR) instr <= pending_instr;
  end

  vox_scan_bsr #(
      .N_BIDIR(N_BIDIR),
      .N_IN   (N_IN)
  ) u_dut (
      .tck         (tck),
      .trst_n      (trst_n),
      .tdi         (tdi),
      .tlr         (tlr),
      .capture_dr  (capture_dr),
      .shift_dr    (shift_dr),
      .update_dr   (update_dr),
      .instr_sample(instr_sample),
      .instr_extest(instr_extest),
      .core_o      (core_o),
      .core_oe     (core_oe),
      .pad_i       (pad_i),
      .bsr_so      (bsr_so),
      .upd_o       (upd_o),
      .upd_oe      (upd_oe)
  );

  int cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL [%s] t=%0t %s", NAME, $time, msg);
  endtask

  always #(TCK_HALF) tck = ~tck;

  always @(posedge tck) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      $fatal(1, "FAIL [%s] watchdog: %0d tck cycles without finishing", NAME, cycles);
  end

  // ------------------------------------------------------------ cell table
  // The specification's boundary register table for the default parameters,
  // one row per cell number: function, input-only port, port index, and the
  // control cell of an output cell (NO_CCELL where the table has none).
  localparam logic [1:0] CELL_OUTPUT = 2'd0;
  localparam logic [1:0] CELL_CONTROL = 2'd1;
  localparam logic [1:0] CELL_INPUT = 2'd2;
  localparam logic [7:0] NO_CCELL = 8'hFF;
  typedef struct packed {
    logic [1:0] kind;
    logic       input_port;
    logic [7:0] port;
    logic [7:0] ccell;
  } cell_row_t;
  localparam int DEFAULT_CELLS = 52;
  localparam cell_row_t DEFAULT_TABLE[DEFAULT_CELLS] = '{
      '{CELL_OUTPUT, 1'b0, 8'd0, 8'd1},
      '{CELL_CONTROL, 1'b0, 8'd0, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd0, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd1, 8'd4},
      '{CELL_CONTROL, 1'b0, 8'd1, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd1, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd2, 8'd7},
      '{CELL_CONTROL, 1'b0, 8'd2, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd2, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd3, 8'd10},
      '{CELL_CONTROL, 1'b0, 8'd3, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd3, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd4, 8'd13},
      '{CELL_CONTROL, 1'b0, 8'd4, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd4, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd5, 8'd16},
      '{CELL_CONTROL, 1'b0, 8'd5, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd5, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd6, 8'd19},
      '{CELL_CONTROL, 1'b0, 8'd6, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd6, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd7, 8'd22},
      '{CELL_CONTROL, 1'b0, 8'd7, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd7, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd8, 8'd25},
      '{CELL_CONTROL, 1'b0, 8'd8, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd8, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd9, 8'd28},
      '{CELL_CONTROL, 1'b0, 8'd9, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd9, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd10, 8'd31},
      '{CELL_CONTROL, 1'b0, 8'd10, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd10, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd11, 8'd34},
      '{CELL_CONTROL, 1'b0, 8'd11, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd11, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd12, 8'd37},
      '{CELL_CONTROL, 1'b0, 8'd12, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd12, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd13, 8'd40},
      '{CELL_CONTROL, 1'b0, 8'd13, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd13, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd14, 8'd43},
      '{CELL_CONTROL, 1'b0, 8'd14, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd14, NO_CCELL},
      '{CELL_OUTPUT, 1'b0, 8'd15, 8'd46},
      '{CELL_CONTROL, 1'b0, 8'd15, NO_CCELL},
      '{CELL_INPUT, 1'b0, 8'd15, NO_CCELL},
      '{CELL_INPUT, 1'b1, 8'd0, NO_CCELL},
      '{CELL_INPUT, 1'b1, 8'd1, NO_CCELL},
      '{CELL_INPUT, 1'b1, 8'd2, NO_CCELL},
      '{CELL_INPUT, 1'b1, 8'd3, NO_CCELL}
  };

  // The same row from the rule the model below uses.
  function automatic cell_row_t rule_row(input int cell_index);
    cell_row_t row;
    row.ccell = NO_CCELL;
    row.input_port = 1'b0;
    if (cell_index >= 3 * N_BIDIR) begin
      row.kind = CELL_INPUT;
      row.input_port = 1'b1;
      row.port = 8'(cell_index - 3 * N_BIDIR);
    end else begin
      row.port = 8'(cell_index / 3);
      case (cell_index % 3)
        0: begin
          row.kind  = CELL_OUTPUT;
          row.ccell = 8'(cell_index + 1);
        end
        1: row.kind = CELL_CONTROL;
        default: row.kind = CELL_INPUT;
      endcase
    end
    return row;
  endfunction

  task automatic check_rule_against_table();
    cell_row_t row;
    for (int n = 0; n < DEFAULT_CELLS; n++) begin
      row = rule_row(n);
      if (row != DEFAULT_TABLE[n])
        fail($sformatf(
             "cell %0d: model rule gives kind %0d port %s%0d ccell %0d, table %0d %s%0d %0d",
             n,
             row.kind,
             row.input_port ? "IN" : "IO",
             row.port,
             row.ccell,
             DEFAULT_TABLE[n].kind,
             DEFAULT_TABLE[n].input_port ? "IN" : "IO",
             DEFAULT_TABLE[n].port,
             DEFAULT_TABLE[n].ccell
             ));
    end
  endtask

  // ------------------------------------------------------------ reference
  // Cell map of the specification: per bidirectional pin p, output 3p,
  // control 3p+1, input 3p+2; per input pin j, input 3*N_BIDIR+j.
  function automatic logic [N_CELLS-1:0] capture_value(input logic [N_BIDIR-1:0] data_o,
                                                       input logic [N_BIDIR-1:0] data_oe,
                                                       input logic [N_PADS-1:0] pads);
    logic [N_CELLS-1:0] cells;
    for (int p = 0; p < N_BIDIR; p++) begin
      cells[3*p]   = data_o[p];
      cells[3*p+1] = data_oe[p];
      cells[3*p+2] = pads[p];
    end
    for (int j = 0; j < N_IN; j++) cells[3*N_BIDIR+j] = pads[N_BIDIR+j];
    return cells;
  endfunction

  // The shift stage is not in the trst_n reset list: unknown after trst_n
  // until the next capture.
  logic [N_CELLS-1:0] ref_cells = '0;
  logic [N_CELLS-1:0] ref_cells_known = '0;
  logic [N_BIDIR-1:0] ref_upd_o = '0;
  logic [N_BIDIR-1:0] ref_upd_oe = '0;
  logic [N_BIDIR-1:0] ref_upd_known = '0;
  bit ref_valid = 1'b0;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ref_cells_known <= '0;
    end else if (bsr_selected && capture_dr) begin
      ref_cells <= capture_value(core_o, core_oe, pad_i);
      ref_cells_known <= '1;
    end else if (bsr_selected && shift_dr) begin
      ref_cells <= {tdi, ref_cells[N_CELLS-1:1]};
      ref_cells_known <= {1'b1, ref_cells_known[N_CELLS-1:1]};
    end
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n || tlr) begin
      ref_upd_o <= '0;
      ref_upd_oe <= '0;
      ref_upd_known <= '1;
      if (!trst_n) ref_valid <= 1'b1;
    end else if (bsr_selected && update_dr) begin
      for (int p = 0; p < N_BIDIR; p++) begin
        ref_upd_o[p] <= ref_cells[3*p];
        ref_upd_oe[p] <= ref_cells[3*p+1];
        ref_upd_known[p] <= ref_cells_known[3*p] && ref_cells_known[3*p+1];
      end
    end
  end

  // Samples on odd times; edges and asynchronous inputs move on even times.
  initial begin
    #5;
    forever begin
      if (ref_valid) begin
        if (((upd_o ^ ref_upd_o) & ref_upd_known) != '0)
          fail($sformatf(
               "upd_o=%h, expected %h (instr %s, %s)",
               upd_o,
               ref_upd_o,
               instr_name(
                   instr
               ),
               tap_name(
                   tap_state
               )
               ));
        if (((upd_oe ^ ref_upd_oe) & ref_upd_known) != '0)
          fail($sformatf(
               "upd_oe=%h, expected %h (instr %s, %s)",
               upd_oe,
               ref_upd_oe,
               instr_name(
                   instr
               ),
               tap_name(
                   tap_state
               )
               ));
        if (trst_n && ref_cells_known[0] && bsr_so !== ref_cells[0])
          fail($sformatf(
               "bsr_so=%b, expected cell 0 = %b (instr %s, %s)",
               bsr_so,
               ref_cells[0],
               instr_name(
                   instr
               ),
               tap_name(
                   tap_state
               )
               ));
      end
      #10;
    end
  end

  // Update latches move only on a falling edge in Update-DR (SAMPLE or
  // EXTEST) or Test-Logic-Reset, or while trst_n is low.
  time last_load_time = 0;
  always @(negedge tck) if ((update_dr && bsr_selected) || tlr) last_load_time = $time;

  always @(upd_o or upd_oe) begin
    if (ref_valid && trst_n && $time != last_load_time)
      fail($sformatf(
           "update latches changed to o=%h oe=%h outside a load edge (%s, %s)",
           upd_o,
           upd_oe,
           instr_name(
               instr
           ),
           tap_name(
               tap_state
           )
           ));
  end

  // ------------------------------------------------------------ stimulus
  function automatic logic [MAX_SCAN-1:0] random_bits();
    logic [MAX_SCAN-1:0] bits;
    for (int i = 0; i < MAX_SCAN; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  task automatic randomize_pins();
    logic [MAX_SCAN-1:0] bits;
    bits = random_bits();
    core_o = bits[N_BIDIR-1:0];
    core_oe = bits[2*N_BIDIR-1:N_BIDIR];
    pad_i = bits[2*N_BIDIR+N_PADS-1:2*N_BIDIR];
  endtask

  `include "tck_tb_tasks.svh"

  task automatic later_in_this_phase();
    repeat (inside_phase(TCK_HALF) - 1) #1;
  endtask

  task automatic select_instr(input instr_e new_instr);
    goto_state(TAP_RUN_IDLE);
    pending_instr = new_instr;
    goto_state(TAP_SHIFT_IR);
    repeat (IR_SCAN_BITS - 1) step(1'b0, 1'($urandom_range(0, 1)));
    step(1'b1);
    step(1'b1);
    step(1'b0);
    if (instr != new_instr) fail("testbench IR model did not load");
  endtask

  // DR scan from Run-Test/Idle. Pins take random values in Capture-DR (held
  // across the capture edge, returned in captured) and move at random during
  // the shift. bits_out collects bsr_so at each Shift-DR falling edge. The
  // update latches are checked not to move on the rising edge into
  // Update-DR; the falling edge there loads them.
  task automatic dr_scan(input logic [MAX_SCAN-1:0] bits_in, input int len,
                         output logic [MAX_SCAN-1:0] bits_out, output logic [N_CELLS-1:0] captured);
    logic [N_BIDIR-1:0] upd_o_before;
    logic [N_BIDIR-1:0] upd_oe_before;
    bits_out = '0;
    goto_state(TAP_RUN_IDLE);
    goto_state(TAP_CAPTURE_DR);
    later_in_this_phase();
    randomize_pins();
    captured = capture_value(core_o, core_oe, pad_i);
    step(1'b0);  // capture edge -> Shift-DR
    for (int i = 0; i < len; i++) begin
      later_in_this_phase();
      randomize_pins();
      @(negedge tck);
      bits_out[i] = bsr_so;
      tdi = bits_in[i];
      tms = (i == len - 1);
      @(posedge tck);
      #1;
    end
    upd_o_before  = upd_o;  // in Exit1-DR
    upd_oe_before = upd_oe;
    step(1'b1);  // Exit1-DR -> Update-DR
    if (upd_o !== upd_o_before || upd_oe !== upd_oe_before)
      fail($sformatf(
           "update latches moved on the rising edge into Update-DR: o=%h oe=%h", upd_o, upd_oe));
    @(negedge tck);
    #1;
    tms = 1'b0;
    @(posedge tck);
    #1;
  endtask

  // Expected serial stream and final cells of a scan: captured cells first,
  // then TDI; cell k after len shifts holds stream[k + len].
  function automatic logic stream_bit(input logic [N_CELLS-1:0] captured,
                                      input logic [MAX_SCAN-1:0] bits_in, input int index);
    return (index < N_CELLS) ? captured[index] : bits_in[index-N_CELLS];
  endfunction

  task automatic check_scan(input string where, input logic [MAX_SCAN-1:0] bits_in, input int len,
                            input logic [MAX_SCAN-1:0] bits_out, input logic [N_CELLS-1:0] captured,
                            input bit expect_update);
    logic exp_bit;
    for (int i = 0; i < len; i++) begin
      exp_bit = stream_bit(captured, bits_in, i);
      if (bits_out[i] !== exp_bit)
        fail($sformatf(
             "%s: bsr_so at shift %0d of %0d = %b, expected %b%s",
             where,
             i,
             len,
             bits_out[i],
             exp_bit,
             (i < N_CELLS) ? cell_desc(
                 i
             ) : " (TDI)"
             ));
    end
    if (expect_update) begin
      for (int p = 0; p < N_BIDIR; p++) begin
        if (upd_o[p] !== stream_bit(captured, bits_in, 3 * p + len))
          fail($sformatf(
               "%s: upd_o[%0d]=%b, expected %b",
               where,
               p,
               upd_o[p],
               stream_bit(
                   captured, bits_in, 3 * p + len
               )
               ));
        if (upd_oe[p] !== stream_bit(captured, bits_in, 3 * p + 1 + len))
          fail($sformatf(
               "%s: upd_oe[%0d]=%b, expected %b",
               where,
               p,
               upd_oe[p],
               stream_bit(
                   captured, bits_in, 3 * p + 1 + len
               )
               ));
      end
    end
  endtask

  function automatic string cell_desc(input int cell_index);
    if (cell_index >= 3 * N_BIDIR)
      return $sformatf(" (cell %0d: input pad_i[%0d])", cell_index, cell_index - 2 * N_BIDIR);
    case (cell_index % 3)
      0: return $sformatf(" (cell %0d: output core_o[%0d])", cell_index, cell_index / 3);
      1: return $sformatf(" (cell %0d: control core_oe[%0d])", cell_index, cell_index / 3);
      default: return $sformatf(" (cell %0d: input pad_i[%0d])", cell_index, cell_index / 3);
    endcase
  endfunction

  // A scan under EXTEST that leaves every latch pair with at least one 1.
  task automatic load_nonzero();
    logic [MAX_SCAN-1:0] bits_in;
    logic [MAX_SCAN-1:0] bits_out;
    logic [ N_CELLS-1:0] captured;
    select_instr(INSTR_EXTEST);
    bits_in = random_bits();
    for (int p = 0; p < N_BIDIR; p++) bits_in[3*p+1] = 1'b1;
    dr_scan(bits_in, N_CELLS, bits_out, captured);
    if (upd_oe !== {N_BIDIR{1'b1}})
      fail($sformatf("EXTEST load: upd_oe=%h, expected all ones", upd_oe));
  endtask

  task automatic trst_pulse(input string where);
    trst_n = 1'b0;
    #1;
    if (upd_o !== '0 || upd_oe !== '0)
      fail($sformatf("%s: trst_n asserted but upd_o=%h upd_oe=%h", where, upd_o, upd_oe));
    repeat ($urandom_range(
        0, 2
    )) begin
      @(negedge tck);
      tms = 1'($urandom_range(0, 1));
      @(posedge tck);
    end
    #1;
    if (upd_o !== '0 || upd_oe !== '0)
      fail($sformatf("%s: trst_n held but upd_o=%h upd_oe=%h", where, upd_o, upd_oe));
    wait_inside_phase();
    trst_n = 1'b1;
  endtask

  initial begin
    logic [MAX_SCAN-1:0] bits_in;
    logic [MAX_SCAN-1:0] bits_out;
    logic [N_CELLS-1:0] captured;
    logic [N_CELLS-1:0] held_cells;
    logic [N_BIDIR-1:0] held_o;
    logic [N_BIDIR-1:0] held_oe;
    int len;
    errors = 0;
    done   = 1'b0;
    #1 trst_n = 1'b0;
    #(2 * TCK_HALF + 3) trst_n = 1'b1;
    if (upd_o !== '0 || upd_oe !== '0) fail("update latches not 0 after power-up trst_n");
    if (N_BIDIR == 16 && N_IN == 4) check_rule_against_table();

    // Cell map, capture, shift and update under SAMPLE and EXTEST, with exact
    // and with shorter or longer scans.
    for (int rep = 0; rep < 24; rep++) begin
      instr_e scan_instr;
      scan_instr = (rep % 2 == 0) ? INSTR_SAMPLE : INSTR_EXTEST;
      if (rep == 0 || instr != scan_instr) select_instr(scan_instr);
      case (rep % 3)
        0: len = N_CELLS;
        1: len = $urandom_range(1, N_CELLS);
        default: len = N_CELLS + $urandom_range(1, 12);
      endcase
      bits_in = random_bits();
      dr_scan(bits_in, len, bits_out, captured);
      check_scan($sformatf("%s scan of %0d", instr_name(scan_instr), len), bits_in, len, bits_out,
                 captured, 1'b1);
    end

    // No capture, shift or update under BYPASS or IDCODE: leave known cells
    // and latches, scan under the other instruction, then shift the cells
    // out without a capture.
    for (int rep = 0; rep < 8; rep++) begin
      instr_e other;
      select_instr((rep % 2 == 0) ? INSTR_SAMPLE : INSTR_EXTEST);
      bits_in = random_bits();
      dr_scan(bits_in, N_CELLS, bits_out, captured);
      held_cells = bits_in[N_CELLS-1:0];
      held_o = upd_o;
      held_oe = upd_oe;
      other = (rep % 4 < 2) ? INSTR_BYPASS : INSTR_IDCODE;
      select_instr(other);
      for (int i = 0; i < 3; i++) begin
        dr_scan(random_bits(), $urandom_range(1, N_CELLS + 4), bits_out, captured);
        if (upd_o !== held_o || upd_oe !== held_oe)
          fail($sformatf(
               "update latches moved under %s: o=%h oe=%h, held o=%h oe=%h",
               instr_name(
                   other
               ),
               upd_o,
               upd_oe,
               held_o,
               held_oe
               ));
      end
      select_instr(INSTR_SAMPLE);
      mask_capture = 1'b1;
      bits_in = random_bits();
      dr_scan(bits_in, N_CELLS, bits_out, captured);
      mask_capture = 1'b0;
      if (bits_out[N_CELLS-1:0] !== held_cells)
        fail($sformatf(
             "shift stage did not hold under %s: %h, expected %h",
             instr_name(
                 other
             ),
             bits_out[N_CELLS-1:0],
             held_cells
             ));
    end

    // Test-Logic-Reset clears the latches on its falling edge, not before.
    for (int rep = 0; rep < 4; rep++) begin
      load_nonzero();
      held_o  = upd_o;
      held_oe = upd_oe;
      goto_state(TAP_SELECT_IR);
      step(1'b1);  // rising edge into Test-Logic-Reset
      if (upd_o !== held_o || upd_oe !== held_oe)
        fail("update latches moved on the rising edge into Test-Logic-Reset");
      @(negedge tck);
      #1;
      if (upd_o !== '0 || upd_oe !== '0)
        fail($sformatf(
             "falling edge in Test-Logic-Reset: upd_o=%h upd_oe=%h, expected 0", upd_o, upd_oe));
      step(1'b0);
    end

    // trst_n in operation: mid-shift, in Update-DR before its falling edge,
    // and in Run-Test/Idle.
    for (int rep = 0; rep < 6; rep++) begin
      load_nonzero();
      goto_state(TAP_SHIFT_DR);
      repeat ($urandom_range(0, N_CELLS)) step(1'b0, 1'($urandom_range(0, 1)));
      wait_inside_phase();
      trst_pulse("trst_n in Shift-DR");
      load_nonzero();
      goto_state(TAP_UPDATE_DR);
      later_in_this_phase();
      trst_pulse("trst_n in Update-DR");
      load_nonzero();
      wait_inside_phase();
      trst_pulse("trst_n in Run-Test/Idle");
    end

    // Random TMS/TDI, instructions, pins and trst_n; the reference model
    // checks between edges.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      logic next_tms;
      next_tms = ($urandom_range(0, 3) == 0);
      if (tap_state == TAP_SELECT_IR && $urandom_range(0, 3) != 0) next_tms = 1'b0;
      if (tap_state == TAP_EXIT1_IR || tap_state == TAP_EXIT2_IR) pending_instr = random_instr();
      step(next_tms, 1'($urandom_range(0, 1)));
      if ($urandom_range(0, 1) == 0) begin
        later_in_this_phase();
        randomize_pins();
      end
      if ($urandom_range(0, 499) == 0) begin
        wait_inside_phase();
        trst_pulse("random trst_n");
      end
    end

    $display("[%s] done: %0d errors, %0d tck cycles", NAME, errors, cycles);
    done = 1'b1;
  end

endmodule

// One top per unit: the default size, and small sizes (no input-only pin,
// and a single input-only pin).
module tb_bsr;
  int seed = 0;
  bit done;
  int errors;

  tb_bsr_core #(
      .N_BIDIR(16),
      .N_IN(4),
      .TCK_HALF(50),
      .NAME("N_BIDIR=16 N_IN=4")
  ) u_default (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_bsr: seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_bsr seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_bsr seed=%0d: %0d errors", seed, errors);
    end
  end

endmodule

module tb_bsr_small;
  int seed = 0;
  bit done_no_input;
  bit done_one_input;
  int errors_no_input;
  int errors_one_input;

  tb_bsr_core #(
      .N_BIDIR(3),
      .N_IN(0),
      .TCK_HALF(40),
      .NAME("N_BIDIR=3 N_IN=0")
  ) u_no_input (
      .done  (done_no_input),
      .errors(errors_no_input)
  );

  tb_bsr_core #(
      .N_BIDIR(1),
      .N_IN(1),
      .TCK_HALF(30),
      .NAME("N_BIDIR=1 N_IN=1")
  ) u_one_input (
      .done  (done_one_input),
      .errors(errors_one_input)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_bsr_small: seed=%0d", seed);
    wait (done_no_input && done_one_input);
    if (errors_no_input + errors_one_input == 0) begin
      $display("PASS tb_bsr_small seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_bsr_small seed=%0d: errors N_IN=0 %0d, N_IN=1 %0d", seed, errors_no_input,
             errors_one_input);
    end
  end

endmodule
