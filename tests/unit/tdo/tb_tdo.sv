// Unit test of vox_scan_tdo driven as the TAP, IR and data registers drive
// it: falling-edge retiming of tdo and tdo_oe, source select by instruction,
// the combinational guard override on tdo_oe with tck running and stopped,
// and trst_n.

module tb_tdo;
  import tck_tb_pkg::*;

  localparam int TCK_HALF = 50;
  localparam int IR_SCAN_BITS = 5;
  localparam int RANDOM_CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int MAX_FAIL_LINES = 40;

  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic ir_so = 1'b0;
  logic bypass_so = 1'b0;
  logic idcode_so = 1'b0;
  logic bsr_so = 1'b0;
  logic guard_override = 1'b0;

  wire tdo;
  wire tdo_oe;

  // TAP and IR as the testbench models them.
  logic [3:0] tap_state = TAP_RESET;
  instr_e instr = INSTR_IDCODE;
  instr_e pending_instr = INSTR_IDCODE;
  wire shift_ir = (tap_state == TAP_SHIFT_IR);
  wire shift_dr = (tap_state == TAP_SHIFT_DR);
  wire instr_idcode = (instr == INSTR_IDCODE);
  wire instr_sample = (instr == INSTR_SAMPLE);
  wire instr_extest = (instr == INSTR_EXTEST);

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) tap_state <= TAP_RESET;
    else tap_state <= tap_next(tap_state, tms);
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) instr <= INSTR_IDCODE;
    else if (tap_state == TAP_RESET) instr <= INSTR_IDCODE;
    else if (tap_state == TAP_UPDATE_IR) instr <= pending_instr;
  end

  // Serial outputs of the shift stages move on the rising edge, as flops do.
  always @(posedge tck) begin
    ir_so <= 1'($urandom_range(0, 1));
    bypass_so <= 1'($urandom_range(0, 1));
    idcode_so <= 1'($urandom_range(0, 1));
    bsr_so <= 1'($urandom_range(0, 1));
  end

  vox_scan_tdo u_dut (
      .tck           (tck),
      .trst_n        (trst_n),
      .shift_ir      (shift_ir),
      .shift_dr      (shift_dr),
      .instr_idcode  (instr_idcode),
      .instr_sample  (instr_sample),
      .instr_extest  (instr_extest),
      .ir_so         (ir_so),
      .bypass_so     (bypass_so),
      .idcode_so     (idcode_so),
      .bsr_so        (bsr_so),
      .guard_override(guard_override),
      .tdo           (tdo),
      .tdo_oe        (tdo_oe)
  );

  int errors = 0;
  int seed = 0;
  int cycles = 0;
  bit source_seen[5];  // IR, BYPASS, IDCODE, SAMPLE, EXTEST

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $time, msg);
  endtask

  // TCK generator; cleared tck_running stops tck at its present level, with
  // edges kept on the same grid. The watchdog counts time, so a stopped
  // clock cannot hang it.
  bit tck_running = 1'b1;
  always begin
    #(TCK_HALF);
    if (tck_running) tck = ~tck;
  end

  always @(posedge tck) cycles++;

  initial begin
    #(2 * TCK_HALF * WATCHDOG_CYCLES);
    $fatal(1, "FAIL watchdog: %0d tck periods without finishing", WATCHDOG_CYCLES);
  end

  // ------------------------------------------------------------ reference
  // Source by the instruction table: IDCODE, SAMPLE/EXTEST (BSR), any other
  // (BYPASS); IR in Shift-IR.
  function automatic logic selected_source(input logic in_shift_ir, input instr_e current);
    if (in_shift_ir) return ir_so;
    case (current)
      INSTR_IDCODE: return idcode_so;
      INSTR_SAMPLE, INSTR_EXTEST: return bsr_so;
      default: return bypass_so;
    endcase
  endfunction

  // tdo is defined after a falling edge in Shift-IR/Shift-DR and after
  // trst_n (0); elsewhere its value is not specified and is not compared.
  logic ref_tdo = 1'b0;
  bit   ref_tdo_known = 1'b0;
  logic ref_oe_flop = 1'b0;
  bit   ref_valid = 1'b0;

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ref_tdo <= 1'b0;
      ref_tdo_known <= 1'b1;
      ref_oe_flop <= 1'b0;
      ref_valid <= 1'b1;
    end else begin
      ref_oe_flop <= shift_ir || shift_dr;
      if (shift_ir || shift_dr) begin
        ref_tdo <= selected_source(shift_ir, instr);
        ref_tdo_known <= 1'b1;
        if (shift_ir) source_seen[0] <= 1'b1;
        else source_seen[int'(instr)+1] <= 1'b1;
      end else begin
        ref_tdo_known <= 1'b0;
      end
    end
  end

  task automatic check_outputs(input string where);
    if (tdo_oe !== (ref_oe_flop && !guard_override))
      fail($sformatf(
           "%s: tdo_oe=%b, expected %b (override %b, %s)",
           where,
           tdo_oe,
           ref_oe_flop && !guard_override,
           guard_override,
           tap_name(
               tap_state
           )
           ));
    if (trst_n && ref_tdo_known && tdo !== ref_tdo)
      fail($sformatf(
           "%s: tdo=%b, expected %b (%s, instr %s)",
           where,
           tdo,
           ref_tdo,
           tap_name(
               tap_state
           ),
           instr_name(
               instr
           )
           ));
    if (!trst_n && (tdo !== 1'b0 || tdo_oe !== 1'b0))
      fail($sformatf("%s: trst_n low but tdo=%b tdo_oe=%b", where, tdo, tdo_oe));
  endtask

  // Samples on odd times; edges and asynchronous inputs move on even times.
  initial begin
    #5;
    forever begin
      if (ref_valid) check_outputs("sample");
      #10;
    end
  end

  // tdo moves only on a falling edge (or trst_n); tdo_oe also follows the
  // override at once.
  time last_fall_time = 0;
  time last_override_time = 0;
  always @(negedge tck) last_fall_time = $time;

  always @(tdo) begin
    if (ref_valid && trst_n && $time != last_fall_time)
      fail($sformatf("tdo changed to %b away from a falling edge", tdo));
  end

  always @(tdo_oe) begin
    if (ref_valid && trst_n && $time != last_fall_time && $time != last_override_time)
      fail($sformatf("tdo_oe changed to %b away from a falling edge or override change", tdo_oe));
  end

  task automatic set_override(input logic value);
    last_override_time = $time;
    guard_override = value;
    #1;
    if (value && tdo_oe !== 1'b0) fail("guard_override high but tdo_oe did not drop at once");
    if (!value && tdo_oe !== ref_oe_flop)
      fail($sformatf("guard_override released: tdo_oe=%b, expected %b", tdo_oe, ref_oe_flop));
  endtask

  // ------------------------------------------------------------ stimulus
  task automatic step(input logic tms_value);
    @(negedge tck);
    tms = tms_value;
    @(posedge tck);
    #1;
  endtask

  task automatic goto_state(input logic [3:0] target);
    logic [31:0] path;
    int len;
    len = tap_path(tap_state, target, path);
    for (int i = 0; i < len; i++) step(path[i]);
  endtask

  task automatic wait_inside_phase();
    if ($urandom_range(0, 1) != 0) @(posedge tck);
    else @(negedge tck);
    repeat (inside_phase(TCK_HALF)) #1;
  endtask

  task automatic later_in_this_phase();
    repeat (inside_phase(TCK_HALF) - 1) #1;
  endtask

  task automatic select_instr(input instr_e new_instr);
    goto_state(TAP_RUN_IDLE);
    pending_instr = new_instr;
    goto_state(TAP_SHIFT_IR);
    repeat (IR_SCAN_BITS - 1) step(1'b0);
    step(1'b1);
    step(1'b1);
    step(1'b0);
  endtask

  // A scan of len bits from Run-Test/Idle, with explicit tdo_oe timing: low
  // on the rising edge into Shift-xR, high from its first falling edge, still
  // high on the rising edge into Exit1-xR, low after that state's falling
  // edge. tdo after each Shift-xR falling edge is the selected source.
  task automatic scan(input bit is_ir, input int len);
    logic  expected_tdo;
    string reg_name;
    reg_name = is_ir ? "IR" : instr_name(instr);
    goto_state(TAP_RUN_IDLE);
    goto_state(is_ir ? TAP_SHIFT_IR : TAP_SHIFT_DR);
    if (tdo_oe !== 1'b0 && !guard_override)
      fail($sformatf("%s scan: tdo_oe high before the first falling edge in Shift", reg_name));
    for (int i = 0; i < len; i++) begin
      if ($urandom_range(0, 1) != 0) begin
        later_in_this_phase();
        ir_so  = ~ir_so;  // sources may move any time before the falling edge
        bsr_so = ~bsr_so;
      end
      @(negedge tck);
      expected_tdo = selected_source(is_ir, instr);
      tms = (i == len - 1);
      #1;
      if (tdo !== expected_tdo)
        fail($sformatf("%s scan bit %0d: tdo=%b, expected %b", reg_name, i, tdo, expected_tdo));
      if (tdo_oe !== !guard_override)
        fail(
            $sformatf(
            "%s scan bit %0d: tdo_oe=%b in Shift (override %b)", reg_name, i, tdo_oe, guard_override
            ));
      // After the falling edge, the sources move again; tdo must not follow.
      later_in_this_phase();
      ir_so = ~ir_so;
      bypass_so = ~bypass_so;
      idcode_so = ~idcode_so;
      bsr_so = ~bsr_so;
      @(posedge tck);
      #1;
      if (tdo !== expected_tdo)
        fail($sformatf(
             "%s scan bit %0d: tdo moved to %b before the next falling edge", reg_name, i, tdo));
    end
    // Now in Exit1-xR.
    if (tdo_oe !== !guard_override)
      fail($sformatf("%s scan: tdo_oe=%b on the rising edge into Exit1", reg_name, tdo_oe));
    @(negedge tck);
    #1;
    if (tdo_oe !== 1'b0)
      fail($sformatf("%s scan: tdo_oe=%b after the falling edge in Exit1", reg_name, tdo_oe));
    tms = 1'b1;
    @(posedge tck);
    #1;
    step(1'b0);
  endtask

  task automatic trst_pulse(input string where);
    trst_n = 1'b0;
    #1;
    if (tdo !== 1'b0 || tdo_oe !== 1'b0)
      fail($sformatf("%s: trst_n asserted but tdo=%b tdo_oe=%b", where, tdo, tdo_oe));
    repeat ($urandom_range(
        0, 2
    )) begin
      @(negedge tck);
      tms = 1'($urandom_range(0, 1));
      #1;
      if (tdo !== 1'b0 || tdo_oe !== 1'b0)
        fail($sformatf(
             "%s: trst_n held across a falling edge but tdo=%b tdo_oe=%b", where, tdo, tdo_oe));
    end
    wait_inside_phase();
    trst_n = 1'b1;
  endtask

  // With tck stopped in Shift-IR or Shift-DR, only the combinational path
  // can move tdo_oe: the override must drop and restore it at once, and tdo
  // must not move. Called one unit after a rising edge in the Shift state;
  // stops tck low after that state's falling edge (tdo_oe high) or high
  // before it (tdo_oe still low from the edge before, in the first shift
  // cycle). Then trst_n, still without an edge, clears both outputs.
  task automatic override_stopped(input logic level, input string where);
    logic tdo_held;
    logic oe_flop;
    if (!level) @(negedge tck);
    tck_running = 1'b0;
    repeat (2 * TCK_HALF + inside_phase(TCK_HALF) - (level ? 1 : 0)) #1;
    tdo_held = tdo;
    oe_flop  = ref_oe_flop;
    if (tdo_oe !== (oe_flop && !guard_override))
      fail($sformatf("%s: tdo_oe=%b with tck stopped, expected %b", where, tdo_oe, oe_flop));
    for (int i = 0; i < 4; i++) begin
      set_override(~guard_override);
      if (tdo_oe !== (oe_flop && !guard_override))
        fail($sformatf(
             "%s: override=%b, tck stopped: tdo_oe=%b, expected %b",
             where,
             guard_override,
             tdo_oe,
             oe_flop && !guard_override
             ));
      if (tdo !== tdo_held) fail($sformatf("%s: tdo moved with tck stopped", where));
      repeat (2 * TCK_HALF - 2) #1;
      #1;
    end
    trst_n = 1'b0;
    #1;
    if (tdo !== 1'b0 || tdo_oe !== 1'b0)
      fail($sformatf("%s: trst_n with tck stopped: tdo=%b tdo_oe=%b", where, tdo, tdo_oe));
    repeat (2 * TCK_HALF - 1) #1;
    trst_n = 1'b1;
    #1;
    if (tdo !== 1'b0 || tdo_oe !== 1'b0)
      fail($sformatf("%s: trst_n released with tck stopped: tdo=%b tdo_oe=%b", where, tdo, tdo_oe));
    #1;
    // Restart at an even time off the edge grid.
    repeat ((TCK_HALF + 20 - ($time % TCK_HALF)) % TCK_HALF) #1;
    tck_running = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_tdo: seed=%0d", seed);
    #1 trst_n = 1'b0;
    #(2 * TCK_HALF + 3) trst_n = 1'b1;

    // Source select and timing for the IR and every instruction.
    for (int rep = 0; rep < 16; rep++) begin
      select_instr(instr_e'(rep % 4));
      scan(1'b1, $urandom_range(1, 12));
      select_instr(instr_e'(rep % 4));
      scan(1'b0, $urandom_range(1, 40));
    end

    // Override at once, whatever the state: in Shift-DR with tdo_oe high,
    // and in random states.
    for (int rep = 0; rep < 12; rep++) begin
      select_instr(random_instr());
      goto_state(TAP_SHIFT_DR);
      step(1'b0);
      later_in_this_phase();
      set_override(1'b1);
      repeat ($urandom_range(0, 3)) step(1'b0);
      wait_inside_phase();
      set_override(1'b0);
      step(1'b0);
      wait_inside_phase();
      set_override(1'b1);
      scan($urandom_range(0, 1), $urandom_range(1, 10));  // a whole scan under override
      set_override(1'b0);
    end

    // Override with tck stopped low (tdo_oe high) and high (before the first
    // falling edge in Shift), in Shift-DR and Shift-IR, each ending in trst_n.
    for (int rep = 0; rep < 8; rep++) begin
      logic stop_level;
      stop_level = rep[0];
      select_instr(random_instr());
      goto_state(rep[1] ? TAP_SHIFT_IR : TAP_SHIFT_DR);
      if (!stop_level) repeat ($urandom_range(0, 3)) step(1'b0);
      override_stopped(
          stop_level, $sformatf(
          "%s, tck stopped %s", rep[1] ? "Shift-IR" : "Shift-DR", stop_level ? "high" : "low"));
      if (guard_override) set_override(1'b0);
    end

    // trst_n in operation: mid Shift-DR and Shift-IR with tdo_oe high, and
    // in random states.
    for (int rep = 0; rep < 12; rep++) begin
      select_instr(random_instr());
      goto_state((rep % 2 == 0) ? TAP_SHIFT_DR : TAP_SHIFT_IR);
      repeat ($urandom_range(1, 5)) step(1'b0);
      wait_inside_phase();
      trst_pulse("trst_n in Shift");
      repeat ($urandom_range(0, 5)) step(1'($urandom_range(0, 1)));
      wait_inside_phase();
      trst_pulse("trst_n in a random state");
    end

    // Random TMS, instructions, override and trst_n.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      logic next_tms;
      next_tms = ($urandom_range(0, 3) == 0);
      if (tap_state == TAP_SELECT_IR && $urandom_range(0, 1) != 0) next_tms = 1'b0;
      if (tap_state == TAP_EXIT1_IR || tap_state == TAP_EXIT2_IR) pending_instr = random_instr();
      step(next_tms);
      if ($urandom_range(0, 29) == 0) begin
        wait_inside_phase();
        set_override(~guard_override);
      end
      if ($urandom_range(0, 399) == 0) begin
        wait_inside_phase();
        trst_pulse("random trst_n");
      end
    end

    for (int s = 0; s < 5; s++) if (!source_seen[s]) fail($sformatf("not covered: source %0d", s));
    if (errors == 0) begin
      $display("PASS tb_tdo seed=%0d cycles=%0d", seed, cycles);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_tdo seed=%0d: %0d errors", seed, errors);
    end
  end

endmodule
