// Unit test of vox_scan_ir driven as the TAP drives it: Capture-IR pattern
// with the synchronized guard status, LSB-first shift, decode of every opcode,
// falling-edge update, Test-Logic-Reset and trst_n; one top per IR length.

module tb_ir_core #(
    parameter int IR_LEN = 5,
    parameter logic [IR_LEN-1:0] IDCODE_OP = 5'b00001,
    parameter logic [IR_LEN-1:0] SAMPLE_OP = 5'b00010,
    parameter logic [IR_LEN-1:0] EXTEST_OP = 5'b00110,
    parameter int TCK_HALF = 50,
    parameter NAME = "ir"
) (
    output bit done,
    output int errors
);
  import tck_tb_pkg::*;

  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int MAX_FAIL_LINES = 40;
  localparam logic [IR_LEN-1:0] BYPASS_OP = {IR_LEN{1'b1}};
  localparam logic [IR_LEN-1:0] ALL_KNOWN = {IR_LEN{1'b1}};

  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic guard_tripped = 1'b0;

  wire ir_so;
  wire [IR_LEN-1:0] ir_value;
  wire instr_bypass;
  wire instr_idcode;
  wire instr_sample;
  wire instr_extest;

  // The TAP as the testbench models it; its decodes drive the unit.
  logic [3:0] tap_state = TAP_RESET;
  wire tlr = (tap_state == TAP_RESET);
  wire capture_ir = (tap_state == TAP_CAPTURE_IR);
  wire shift_ir = (tap_state == TAP_SHIFT_IR);
  wire update_ir = (tap_state == TAP_UPDATE_IR);

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) tap_state <= TAP_RESET;
    else tap_state <= tap_next(tap_state, tms);
  end

  vox_scan_ir #(
      .IR_LEN   (IR_LEN),
      .IDCODE_OP(IDCODE_OP),
      .SAMPLE_OP(SAMPLE_OP),
      .EXTEST_OP(EXTEST_OP)
  ) u_dut (
      .tck          (tck),
      .trst_n       (trst_n),
      .tdi          (tdi),
      .tlr          (tlr),
      .capture_ir   (capture_ir),
      .shift_ir     (shift_ir),
      .update_ir    (update_ir),
      .guard_tripped(guard_tripped),
      .ir_so        (ir_so),
      .ir_value     (ir_value),
      .instr_bypass (instr_bypass),
      .instr_idcode (instr_idcode),
      .instr_sample (instr_sample),
      .instr_extest (instr_extest)
  );

  int cycles = 0;
  bit opcode_seen[1<<IR_LEN];
  bit capture_seen[2];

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

  // ------------------------------------------------------------ reference
  function automatic logic [IR_LEN-1:0] capture_pattern(input logic status);
    logic [IR_LEN-1:0] pattern;
    pattern = '0;
    pattern[0] = 1'b1;
    pattern[1] = 1'b0;
    pattern[CAPTURE_IR_STATUS_BIT] = status;
    return pattern;
  endfunction

  // Decode flags {bypass, idcode, sample, extest} from the instruction table.
  function automatic logic [3:0] decode(input logic [IR_LEN-1:0] opcode);
    if (opcode == IDCODE_OP) return 4'b0100;
    if (opcode == SAMPLE_OP) return 4'b0010;
    if (opcode == EXTEST_OP) return 4'b0001;
    return 4'b1000;
  endfunction

  // guard_tripped through two tck flops (not reset, valid after two edges).
  logic sync_first = 1'b0;
  logic sync_second = 1'b0;
  int   sync_edges = 0;
  always @(posedge tck) begin
    sync_first  <= guard_tripped;
    sync_second <= sync_first;
    if (sync_edges < 2) sync_edges <= sync_edges + 1;
  end

  logic [IR_LEN-1:0] ref_shift = '0;
  logic [IR_LEN-1:0] ref_shift_known = '0;
  always @(posedge tck) begin
    if (trst_n && capture_ir) begin
      ref_shift <= capture_pattern(sync_second);
      ref_shift_known <= ALL_KNOWN;
      if (sync_edges < 2) ref_shift_known[CAPTURE_IR_STATUS_BIT] <= 1'b0;
    end else if (trst_n && shift_ir) begin
      ref_shift <= {tdi, ref_shift[IR_LEN-1:1]};
      ref_shift_known <= {1'b1, ref_shift_known[IR_LEN-1:1]};
    end
  end

  logic [IR_LEN-1:0] ref_latch = '0;
  logic [IR_LEN-1:0] ref_latch_known = '0;
  bit ref_valid = 1'b0;
  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ref_latch <= IDCODE_OP;
      ref_latch_known <= ALL_KNOWN;
      ref_valid <= 1'b1;
    end else if (tlr) begin
      ref_latch <= IDCODE_OP;
      ref_latch_known <= ALL_KNOWN;
    end else if (update_ir) begin
      ref_latch <= ref_shift;
      ref_latch_known <= ref_shift_known;
    end
  end

  // ------------------------------------------------------------ checks
  task automatic check_latch(input string where);
    logic [3:0] flags;
    flags = {instr_bypass, instr_idcode, instr_sample, instr_extest};
    if (((ir_value ^ ref_latch) & ref_latch_known) != '0)
      fail($sformatf(
           "%s: ir_value=%b, expected %b (known bits %b)",
           where,
           ir_value,
           ref_latch,
           ref_latch_known
           ));
    if (ref_latch_known == ALL_KNOWN && flags !== decode(ref_latch))
      fail($sformatf(
           "%s: flags {bypass,idcode,sample,extest}=%b, expected %b for opcode %b",
           where,
           flags,
           decode(
               ref_latch
           ),
           ref_latch
           ));
    if ($countones(flags) != 1)
      fail($sformatf("%s: decode flags %b not one-hot (ir_value=%b)", where, flags, ir_value));
    else if (flags !== decode(ir_value))
      fail($sformatf(
           "%s: flags %b do not decode ir_value %b (expected %b)",
           where,
           flags,
           ir_value,
           decode(
               ir_value
           )
           ));
  endtask

  // Samples on odd times; edges and asynchronous inputs move on even times.
  initial begin
    #5;
    forever begin
      if (ref_valid) check_latch("sample");
      #10;
    end
  end

  // ir_so is what TDO retimes on the falling edge in Shift-IR.
  always @(negedge tck) begin
    if (ref_valid && trst_n && shift_ir && ref_shift_known[0] && ir_so !== ref_shift[0])
      fail($sformatf(
           "ir_so=%b in Shift-IR, expected %b (shift stage %b)", ir_so, ref_shift[0], ref_shift));
  end

  // The latch and decode may move only on a falling edge in Update-IR or
  // Test-Logic-Reset, or while trst_n is low.
  time last_load_time = 0;
  always @(negedge tck) if (update_ir || tlr) last_load_time = $time;

  always @(ir_value or instr_bypass or instr_idcode or instr_sample or instr_extest) begin
    if (ref_valid && trst_n && $time != last_load_time)
      fail($sformatf(
           "IR latch or decode changed to %b flags %b outside a load edge",
           ir_value,
           {
             instr_bypass, instr_idcode, instr_sample, instr_extest
           }
           ));
  end

  // ------------------------------------------------------------ stimulus
  `include "tck_tb_tasks.svh"

  // Wait a random even time inside the current (high) phase; called right
  // after step(), i.e. one unit past a rising edge.
  task automatic later_in_this_phase();
    repeat (inside_phase(TCK_HALF) - 1) #1;
  endtask

  // From Shift-IR: shift value in while collecting what comes out, then
  // Exit1-IR, Update-IR (checking the falling-edge load), Run-Test/Idle.
  task automatic shift_and_update(input logic [IR_LEN-1:0] value,
                                  output logic [IR_LEN-1:0] shifted_out);
    logic [IR_LEN-1:0] before_update;
    logic [3:0] flags_before;
    for (int i = 0; i < IR_LEN; i++) begin
      @(negedge tck);
      shifted_out[i] = ir_so;
      tdi = value[i];
      tms = (i == IR_LEN - 1);
      @(posedge tck);
      #1;
    end
    before_update = ir_value;
    flags_before  = {instr_bypass, instr_idcode, instr_sample, instr_extest};
    step(1'b1);  // Exit1-IR -> Update-IR
    if (ir_value !== before_update || {instr_bypass, instr_idcode, instr_sample, instr_extest} !== flags_before)
      fail($sformatf(
           "IR latch moved on the rising edge into Update-IR: %b -> %b", before_update, ir_value));
    @(negedge tck);
    #1;
    if (ir_value !== value)
      fail($sformatf(
           "after the falling edge in Update-IR: ir_value=%b, expected %b", ir_value, value));
    if ({instr_bypass, instr_idcode, instr_sample, instr_extest} !== decode(value))
      fail($sformatf(
           "opcode %b: flags {bypass,idcode,sample,extest}=%b, expected %b",
           value,
           {
             instr_bypass, instr_idcode, instr_sample, instr_extest
           },
           decode(
               value
           )
           ));
    tms = 1'b0;
    @(posedge tck);
    #1;
  endtask

  task automatic ir_scan(input logic [IR_LEN-1:0] value, output logic [IR_LEN-1:0] shifted_out);
    goto_state(TAP_RUN_IDLE);
    goto_state(TAP_SHIFT_IR);
    shift_and_update(value, shifted_out);
  endtask

  // Capture with guard_tripped changed during Select-DR (two edges to
  // synchronize before the capture edge: new value) or during Select-IR
  // (one edge: the old value is still in the second flop).
  task automatic capture_case(input logic new_status, input bit two_edges);
    logic [IR_LEN-1:0] shifted_out;
    logic [IR_LEN-1:0] expected;
    logic old_status;
    goto_state(TAP_RUN_IDLE);
    step(1'b0);
    step(1'b0);
    step(1'b0);
    old_status = guard_tripped;
    step(1'b1);  // Select-DR
    if (two_edges) begin
      later_in_this_phase();
      guard_tripped = new_status;
    end
    step(1'b1);  // Select-IR
    if (!two_edges) begin
      later_in_this_phase();
      guard_tripped = new_status;
    end
    step(1'b0);  // Capture-IR
    step(1'b0);  // capture edge -> Shift-IR
    shift_and_update(IDCODE_OP, shifted_out);
    expected = capture_pattern(two_edges ? new_status : old_status);
    if (shifted_out !== expected)
      fail($sformatf(
           "Capture-IR (guard_tripped %b -> %b, %s): shifted out %b, expected %b",
           old_status,
           new_status,
           two_edges ? "two sync edges" : "one sync edge",
           shifted_out,
           expected
           ));
    else if (two_edges) capture_seen[new_status] = 1'b1;
  endtask

  task automatic trst_pulse(input string where);
    int hold_edges;
    trst_n = 1'b0;
    #1;
    if (ir_value !== IDCODE_OP || {instr_bypass, instr_idcode, instr_sample, instr_extest} !== 4'b0100)
      fail($sformatf(
           "%s: trst_n asserted but ir_value=%b flags=%b",
           where,
           ir_value,
           {
             instr_bypass, instr_idcode, instr_sample, instr_extest
           }
           ));
    hold_edges = $urandom_range(0, 3);
    for (int i = 0; i < hold_edges; i++) begin
      @(negedge tck);
      tms = 1'($urandom_range(0, 1));
      tdi = 1'($urandom_range(0, 1));
      @(posedge tck);
    end
    wait_inside_phase();
    trst_n = 1'b1;
  endtask

  initial begin
    logic [IR_LEN-1:0] shifted_out;
    logic [IR_LEN-1:0] opcode;
    errors = 0;
    done   = 1'b0;
    #1 trst_n = 1'b0;
    #(2 * TCK_HALF + 3) trst_n = 1'b1;
    if (ir_value !== IDCODE_OP) fail($sformatf("after trst_n ir_value=%b", ir_value));

    // Capture-IR with both guard_tripped values, settled and at the edge.
    for (int rep = 0; rep < 4; rep++) begin
      capture_case(1'b1, 1'b1);
      capture_case(1'b0, 1'b1);
      capture_case(1'b1, 1'b0);
      capture_case(1'b0, 1'b0);
    end

    // Every opcode, in a random order of two passes.
    for (int pass = 0; pass < 2; pass++) begin
      for (int op = 0; op < (1 << IR_LEN); op++) begin
        opcode = (pass == 0) ? IR_LEN'(op) : IR_LEN'($urandom());
        ir_scan(opcode, shifted_out);
        if (shifted_out !== capture_pattern(guard_tripped))
          fail($sformatf(
               "capture while loading %b: shifted out %b, expected %b",
               opcode,
               shifted_out,
               capture_pattern(
                   guard_tripped
               )
               ));
        if (ir_value === opcode) opcode_seen[opcode] = 1'b1;
      end
    end

    // Test-Logic-Reset selects IDCODE on its falling edge, not before.
    for (int rep = 0; rep < 4; rep++) begin
      ir_scan((rep % 2 == 0) ? EXTEST_OP : SAMPLE_OP, shifted_out);
      opcode = ir_value;
      goto_state(TAP_SELECT_IR);
      step(1'b1);  // rising edge into Test-Logic-Reset
      if (ir_value !== opcode)
        fail($sformatf("IR latch left %b on the rising edge into Test-Logic-Reset", opcode));
      @(negedge tck);
      #1;
      if (ir_value !== IDCODE_OP || !instr_idcode)
        fail($sformatf(
             "falling edge in Test-Logic-Reset: ir_value=%b instr_idcode=%b", ir_value, instr_idcode
             ));
      step(1'b0);
    end

    // Five rising edges with TMS = 1 from every state, with EXTEST loaded
    // first: the falling edge in Test-Logic-Reset selects IDCODE.
    for (int s = 0; s < 16; s++) begin
      ir_scan(EXTEST_OP, shifted_out);
      goto_state(4'(s));
      repeat (5) step(1'b1);
      if (tap_state != TAP_RESET) fail("testbench TAP did not reach Test-Logic-Reset");
      @(negedge tck);
      #1;
      if (ir_value !== IDCODE_OP ||
          {instr_bypass, instr_idcode, instr_sample, instr_extest} !== 4'b0100)
        fail($sformatf(
             "five tms=1 from %s: ir_value=%b flags=%b, expected IDCODE",
             tap_name(
                 4'(s)
             ),
             ir_value,
             {
               instr_bypass, instr_idcode, instr_sample, instr_extest
             }
             ));
      step(1'b0);
    end

    // trst_n in operation: mid Shift-IR, in Update-IR before its falling
    // edge, and in Run-Test/Idle, each in a random phase.
    for (int rep = 0; rep < 6; rep++) begin
      ir_scan(EXTEST_OP, shifted_out);
      goto_state(TAP_SHIFT_IR);
      repeat ($urandom_range(0, IR_LEN - 1)) step(1'b0, 1'($urandom_range(0, 1)));
      wait_inside_phase();
      trst_pulse("trst_n in Shift-IR");
      ir_scan(SAMPLE_OP, shifted_out);
      goto_state(TAP_UPDATE_IR);
      later_in_this_phase();
      trst_pulse("trst_n in Update-IR");
      ir_scan(EXTEST_OP, shifted_out);
      wait_inside_phase();
      trst_pulse("trst_n in Run-Test/Idle");
    end

    // Random TMS/TDI streams, guard_tripped moving asynchronously, trst_n now
    // and then; the reference model checks every edge.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      logic next_tms;
      next_tms = ($urandom_range(0, 2) == 0);
      if (tap_state == TAP_SELECT_IR && $urandom_range(0, 3) != 0) next_tms = 1'b0;
      step(next_tms, 1'($urandom_range(0, 1)));
      if ($urandom_range(0, 15) == 0) begin
        later_in_this_phase();
        guard_tripped = ~guard_tripped;
      end
      if ($urandom_range(0, 299) == 0) begin
        wait_inside_phase();
        trst_pulse("random trst_n");
      end
    end

    for (int op = 0; op < (1 << IR_LEN); op++)
    if (!opcode_seen[op]) fail($sformatf("not covered: opcode %b", IR_LEN'(op)));
    if (!capture_seen[0] || !capture_seen[1]) fail("not covered: Capture-IR status 0 and 1");
    $display("[%s] done: %0d errors, %0d tck cycles", NAME, errors, cycles);
    done = 1'b1;
  end

endmodule

// One top per parameter set, each its own unit: the default length and
// opcodes, a longer register with opcodes unlike the defaults, and the
// shortest legal register, where the status bit is the top bit.
module tb_ir;
  int seed = 0;
  bit done;
  int errors;

  tb_ir_core #(
      .IR_LEN(5),
      .IDCODE_OP(5'b00001),
      .SAMPLE_OP(5'b00010),
      .EXTEST_OP(5'b00110),
      .TCK_HALF(50),
      .NAME("IR_LEN=5")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_ir: seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_ir IR_LEN=5 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_ir IR_LEN=5 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule

module tb_ir_len8;
  int seed = 0;
  bit done;
  int errors;

  tb_ir_core #(
      .IR_LEN(8),
      .IDCODE_OP(8'hA5),
      .SAMPLE_OP(8'h3C),
      .EXTEST_OP(8'h81),
      .TCK_HALF(40),
      .NAME("IR_LEN=8")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_ir_len8: seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_ir_len8 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_ir_len8 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule

module tb_ir_len3;
  int seed = 0;
  bit done;
  int errors;

  tb_ir_core #(
      .IR_LEN(3),
      .IDCODE_OP(3'b001),
      .SAMPLE_OP(3'b010),
      .EXTEST_OP(3'b101),
      .TCK_HALF(30),
      .NAME("IR_LEN=3")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_ir_len3: seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_ir_len3 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_ir_len3 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule
