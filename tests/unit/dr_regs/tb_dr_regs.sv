// Unit test of vox_scan_dr_regs driven as the TAP and IR drive it: BYPASS
// captures 0 and delays TDI by one shift, IDCODE captures the parameter and
// shifts LSB first, each holds while not selected; two IDCODE values.

module tb_dr_regs_core #(
    parameter logic [31:0] IDCODE = 32'h1B5C_A0C3,
    parameter int TCK_HALF = 50,
    parameter NAME = "dr_regs"
) (
    output bit done,
    output int errors
);
  import tck_tb_pkg::*;

  localparam int IR_SCAN_BITS = 5;
  localparam int MAX_SCAN = 256;
  localparam int RANDOM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int IDCODE_SCAN_LENGTHS[4] = '{1, 31, 32, 33};

  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;

  wire bypass_so;
  wire idcode_so;

  // TAP and IR as the testbench models them. The instruction loads on the
  // falling edge in Update-IR and goes to IDCODE in Test-Logic-Reset/trst_n.
  logic [3:0] tap_state = TAP_RESET;
  instr_e instr = INSTR_IDCODE;
  instr_e pending_instr = INSTR_IDCODE;
  bit mask_capture = 1'b0;  // unit-level only: shift without a capture first
  wire capture_dr = (tap_state == TAP_CAPTURE_DR) && !mask_capture;
  wire shift_dr = (tap_state == TAP_SHIFT_DR);
  wire instr_bypass = (instr == INSTR_BYPASS);
  wire instr_idcode = (instr == INSTR_IDCODE);

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) tap_state <= TAP_RESET;
    else tap_state <= tap_next(tap_state, tms);
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) instr <= INSTR_IDCODE;
    else if (tap_state == TAP_RESET) instr <= INSTR_IDCODE;
    else if (tap_state == TAP_UPDATE_IR) instr <= pending_instr;
  end

  vox_scan_dr_regs #(
      .IDCODE(IDCODE)
  ) u_dut (
      .tck         (tck),
      .trst_n      (trst_n),
      .tdi         (tdi),
      .capture_dr  (capture_dr),
      .shift_dr    (shift_dr),
      .instr_bypass(instr_bypass),
      .instr_idcode(instr_idcode),
      .bypass_so   (bypass_so),
      .idcode_so   (idcode_so)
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

  // ------------------------------------------------------------ reference
  // Neither register is in the trst_n reset list, so trst_n makes the
  // reference unknown until the next capture.
  logic ref_bypass = 1'b0;
  bit ref_bypass_known = 1'b0;
  logic [31:0] ref_idcode = '0;
  logic [31:0] ref_idcode_known = '0;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ref_bypass_known <= 1'b0;
      ref_idcode_known <= '0;
    end else begin
      if (instr_bypass && capture_dr) begin
        ref_bypass <= 1'b0;
        ref_bypass_known <= 1'b1;
      end else if (instr_bypass && shift_dr) begin
        ref_bypass <= tdi;
        ref_bypass_known <= 1'b1;
      end
      if (instr_idcode && capture_dr) begin
        ref_idcode <= IDCODE;
        ref_idcode_known <= '1;
      end else if (instr_idcode && shift_dr) begin
        ref_idcode <= {tdi, ref_idcode[31:1]};
        ref_idcode_known <= {1'b1, ref_idcode_known[31:1]};
      end
    end
  end

  // Samples on odd times; edges and asynchronous inputs move on even times.
  initial begin
    #5;
    forever begin
      if (trst_n && ref_bypass_known && bypass_so !== ref_bypass)
        fail($sformatf(
             "bypass_so=%b, expected %b (instr %s, %s)",
             bypass_so,
             ref_bypass,
             instr_name(
                 instr
             ),
             tap_name(
                 tap_state
             )
             ));
      if (trst_n && ref_idcode_known[0] && idcode_so !== ref_idcode[0])
        fail($sformatf(
             "idcode_so=%b, expected %b (instr %s, %s)",
             idcode_so,
             ref_idcode[0],
             instr_name(
                 instr
             ),
             tap_name(
                 tap_state
             )
             ));
      #10;
    end
  end

  // ------------------------------------------------------------ stimulus
  `include "tck_tb_tasks.svh"

  // Walk an IR scan; the testbench IR model loads the instruction.
  task automatic select_instr(input instr_e new_instr);
    goto_state(TAP_RUN_IDLE);
    pending_instr = new_instr;
    goto_state(TAP_SHIFT_IR);
    repeat (IR_SCAN_BITS - 1) step(1'b0, 1'($urandom_range(0, 1)));
    step(1'b1);  // Exit1-IR
    step(1'b1);  // Update-IR
    step(1'b0);  // falling edge loads; Run-Test/Idle
    if (instr != new_instr) fail("testbench IR model did not load");
  endtask

  // DR scan from Run-Test/Idle: capture, shift len bits in (collecting the
  // selected register's serial output at each Shift-DR falling edge, where
  // TDO retimes it), then update and back to Run-Test/Idle.
  task automatic dr_scan(input logic [MAX_SCAN-1:0] bits_in, input int len,
                         output logic [MAX_SCAN-1:0] bypass_out,
                         output logic [MAX_SCAN-1:0] idcode_out);
    bypass_out = '0;
    idcode_out = '0;
    goto_state(TAP_RUN_IDLE);
    goto_state(TAP_SHIFT_DR);
    for (int i = 0; i < len; i++) begin
      @(negedge tck);
      bypass_out[i] = bypass_so;
      idcode_out[i] = idcode_so;
      tdi = bits_in[i];
      tms = (i == len - 1);
      @(posedge tck);
      #1;
    end
    step(1'b1);  // Update-DR
    step(1'b0);
  endtask

  function automatic logic [MAX_SCAN-1:0] random_bits();
    logic [MAX_SCAN-1:0] bits;
    for (int i = 0; i < MAX_SCAN; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  task automatic trst_pulse();
    wait_inside_phase();
    trst_n = 1'b0;
    repeat ($urandom_range(
        0, 2
    )) begin
      @(negedge tck);
      tms = 1'($urandom_range(0, 1));
      @(posedge tck);
    end
    wait_inside_phase();
    trst_n = 1'b1;
  endtask

  initial begin
    logic [MAX_SCAN-1:0] bits_in;
    logic [MAX_SCAN-1:0] bypass_out;
    logic [MAX_SCAN-1:0] idcode_out;
    logic [MAX_SCAN-1:0] expected;
    logic held_bypass;
    logic [31:0] held_idcode;
    int len;
    errors = 0;
    done   = 1'b0;
    #1 trst_n = 1'b0;
    #(2 * TCK_HALF + 3) trst_n = 1'b1;

    // Register lengths: BYPASS is one bit (a 1 shifted in by a one-bit scan
    // is what the register holds, and the next capture replaces it by 0);
    // IDCODE is 32 bits, seen through scans of 1, 31, 32 and 33 bits.
    select_instr(INSTR_BYPASS);
    for (int rep = 0; rep < 4; rep++) begin
      bits_in = '1;
      dr_scan(bits_in, 1, bypass_out, idcode_out);
      if (bypass_out[0] !== 1'b0)
        fail($sformatf("BYPASS one-bit scan %0d: shifted out %b, expected 0", rep, bypass_out[0]));
      if (bypass_so !== 1'b1)
        fail($sformatf(
             "BYPASS one-bit scan %0d: register holds %b, expected the 1 shifted in", rep, bypass_so
             ));
    end
    select_instr(INSTR_IDCODE);
    foreach (IDCODE_SCAN_LENGTHS[k]) begin
      len = IDCODE_SCAN_LENGTHS[k];
      bits_in = random_bits();
      dr_scan(bits_in, len, bypass_out, idcode_out);
      for (int i = 0; i < len; i++) begin
        expected[i] = (i < 32) ? IDCODE[i] : bits_in[i-32];
        if (idcode_out[i] !== expected[i])
          fail($sformatf(
               "IDCODE scan of %0d: bit %0d = %b, expected %b", len, i, idcode_out[i], expected[i]
               ));
      end
    end

    for (int rep = 0; rep < 20; rep++) begin
      // BYPASS: a 0 first, then TDI one shift late.
      select_instr(INSTR_BYPASS);
      len = $urandom_range(1, 80);
      bits_in = random_bits();
      dr_scan(bits_in, len, bypass_out, idcode_out);
      expected = {bits_in[MAX_SCAN-2:0], 1'b0};
      for (int i = 0; i < len; i++)
      if (bypass_out[i] !== expected[i])
        fail($sformatf(
             "BYPASS shift %0d of %0d: got %b, expected %b", i, len, bypass_out[i], expected[i]));

      // IDCODE: the parameter LSB first, then TDI after 32 shifts.
      select_instr(INSTR_IDCODE);
      bits_in = random_bits();
      dr_scan(bits_in, 64, bypass_out, idcode_out);
      if (idcode_out[31:0] !== IDCODE)
        fail($sformatf("IDCODE shifted out %h, expected %h", idcode_out[31:0], IDCODE));
      if (idcode_out[63:32] !== bits_in[31:0])
        fail($sformatf(
             "IDCODE register passed TDI as %h, expected %h", idcode_out[63:32], bits_in[31:0]));
    end

    // Hold while not selected: leave known contents, run scans under the
    // other instructions, then read the contents back (IDCODE without a
    // capture, so the whole register is seen).
    for (int rep = 0; rep < 12; rep++) begin
      instr_e other;
      select_instr(INSTR_BYPASS);
      bits_in = random_bits();
      len = $urandom_range(1, 8);
      dr_scan(bits_in, len, bypass_out, idcode_out);
      held_bypass = bits_in[len-1];
      for (int i = 0; i < 3; i++) begin
        other = instr_e'($urandom_range(1, 3));
        select_instr(other);
        dr_scan(random_bits(), $urandom_range(1, 40), bypass_out, idcode_out);
        if (bypass_so !== held_bypass)
          fail($sformatf(
               "BYPASS register moved under %s: %b, held %b",
               instr_name(
                   other
               ),
               bypass_so,
               held_bypass
               ));
      end

      select_instr(INSTR_IDCODE);
      bits_in = random_bits();
      dr_scan(bits_in, 32, bypass_out, idcode_out);
      held_idcode = bits_in[31:0];
      for (int i = 0; i < 3; i++) begin
        other = instr_e'($urandom_range(0, 2));
        if (other == INSTR_IDCODE) other = INSTR_EXTEST;
        select_instr(other);
        dr_scan(random_bits(), $urandom_range(1, 40), bypass_out, idcode_out);
        if (idcode_so !== held_idcode[0])
          fail($sformatf(
               "IDCODE register moved under %s: bit 0 %b, held %b",
               instr_name(
                   other
               ),
               idcode_so,
               held_idcode[0]
               ));
      end
      select_instr(INSTR_IDCODE);
      mask_capture = 1'b1;
      dr_scan(random_bits(), 32, bypass_out, idcode_out);
      mask_capture = 1'b0;
      if (idcode_out[31:0] !== held_idcode)
        fail($sformatf(
             "IDCODE register did not hold while not selected: %h, expected %h",
             idcode_out[31:0],
             held_idcode
             ));
    end

    // trst_n in operation, mid-shift or elsewhere, then normal access again.
    for (int rep = 0; rep < 10; rep++) begin
      select_instr(random_instr());
      goto_state(TAP_SHIFT_DR);
      repeat ($urandom_range(0, 20)) step(1'b0, 1'($urandom_range(0, 1)));
      trst_pulse();
      if (instr != INSTR_IDCODE) fail("testbench IR model not reset");
      bits_in = random_bits();
      dr_scan(bits_in, 32, bypass_out, idcode_out);
      if (idcode_out[31:0] !== IDCODE)
        fail($sformatf("after trst_n: IDCODE shifted out %h, expected %h", idcode_out[31:0], IDCODE
             ));
    end

    // Random TMS/TDI with random instructions and trst_n; the reference model
    // checks between edges.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      logic next_tms;
      next_tms = ($urandom_range(0, 2) == 0);
      if (tap_state == TAP_SELECT_IR && $urandom_range(0, 3) != 0) next_tms = 1'b0;
      if (tap_state == TAP_EXIT1_IR || tap_state == TAP_EXIT2_IR) pending_instr = random_instr();
      step(next_tms, 1'($urandom_range(0, 1)));
      if ($urandom_range(0, 399) == 0) trst_pulse();
    end

    $display("[%s] done: %0d errors, %0d tck cycles", NAME, errors, cycles);
    done = 1'b1;
  end

endmodule

module tb_dr_regs;
  int seed = 0;
  bit done_default;
  bit done_other;
  int errors_default;
  int errors_other;

  tb_dr_regs_core #(
      .IDCODE(32'h1B5C_A0C3),
      .TCK_HALF(50),
      .NAME("IDCODE=1B5CA0C3")
  ) u_default (
      .done  (done_default),
      .errors(errors_default)
  );

  tb_dr_regs_core #(
      .IDCODE(32'hE4A3_5F27),
      .TCK_HALF(40),
      .NAME("IDCODE=E4A35F27")
  ) u_other (
      .done  (done_other),
      .errors(errors_other)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_dr_regs: seed=%0d", seed);
    wait (done_default && done_other);
    if (errors_default + errors_other == 0) begin
      $display("PASS tb_dr_regs seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_dr_regs seed=%0d: errors %0d and %0d", seed, errors_default, errors_other);
    end
  end

endmodule
