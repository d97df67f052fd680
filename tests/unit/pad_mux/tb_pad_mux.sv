// Unit test of vox_scan_pad_mux against the specification's pad multiplexer
// table: every pin through all 512 rows of its inputs, random vectors and
// select changes, core_i = pad_i, at three widths. The mux has no state.

module tb_pad_mux_core #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4,
    parameter int TCK_HALF = 50,
    parameter NAME = "pad_mux"
) (
    output bit done,
    output int errors
);
  localparam int N_PADS = N_BIDIR + N_IN;
  localparam int VECTORS_PER_SELECT = 200;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int MAX_FAIL_LINES = 40;

  logic tck = 1'b0;
  logic instr_extest = 1'b0;
  logic tap_tlr = 1'b1;
  logic guard_override = 1'b0;
  logic [N_BIDIR-1:0] core_o = '0;
  logic [N_BIDIR-1:0] core_oe = '0;
  logic [N_BIDIR-1:0] upd_o = '0;
  logic [N_BIDIR-1:0] upd_oe = '0;
  logic [N_BIDIR-1:0] safe_o = '0;
  logic [N_BIDIR-1:0] safe_oe = '0;
  logic [N_PADS-1:0] pad_i = '0;

  wire [N_BIDIR-1:0] pad_o;
  wire [N_BIDIR-1:0] pad_oe;
  wire [N_PADS-1:0] core_i;

  vox_scan_pad_mux #(
      .N_BIDIR(N_BIDIR),
      .N_IN   (N_IN)
  ) u_dut (
      .instr_extest  (instr_extest),
      .tap_tlr       (tap_tlr),
      .guard_override(guard_override),
      .core_o        (core_o),
      .core_oe       (core_oe),
      .upd_o         (upd_o),
      .upd_oe        (upd_oe),
      .safe_o        (safe_o),
      .safe_oe       (safe_oe),
      .pad_i         (pad_i),
      .pad_o         (pad_o),
      .pad_oe        (pad_oe),
      .core_i        (core_i)
  );

  int cycles = 0;
  int combo_checked[8];

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL [%s] t=%0t %s", NAME, $time, msg);
  endtask

  // The clock only paces the stimulus; the mux has no state.
  always #(TCK_HALF) tck = ~tck;

  always @(posedge tck) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      $fatal(1, "FAIL [%s] watchdog: %0d tck cycles without finishing", NAME, cycles);
  end

  function automatic logic [N_BIDIR-1:0] random_pins();
    logic [N_BIDIR-1:0] bits;
    for (int i = 0; i < N_BIDIR; i++) bits[i] = 1'($urandom_range(0, 1));
    return bits;
  endfunction

  function automatic logic [N_PADS-1:0] random_pads();
    logic [N_PADS-1:0] bits;
    for (int i = 0; i < N_PADS; i++) bits[i] = 1'($urandom_range(0, 1));
    return bits;
  endfunction

  task automatic randomize_data();
    core_o  = random_pins();
    core_oe = random_pins();
    upd_o   = random_pins();
    upd_oe  = random_pins();
    safe_o  = random_pins();
    safe_oe = random_pins();
    pad_i   = random_pads();
  endtask

  // Reference: the specification's table, pin by pin.
  task automatic check_pins(input string where);
    logic expected_o;
    logic expected_oe;
    bit   test_owned;
    test_owned = instr_extest && !tap_tlr;
    for (int p = 0; p < N_BIDIR; p++) begin
      if (guard_override) begin
        expected_o  = safe_o[p];
        expected_oe = safe_oe[p];
      end else if (test_owned) begin
        expected_o  = upd_o[p];
        expected_oe = upd_oe[p];
      end else begin
        expected_o  = core_o[p];
        expected_oe = core_oe[p];
      end
      if (pad_o[p] !== expected_o || pad_oe[p] !== expected_oe)
        fail($sformatf(
             "%s: override=%b extest=%b tlr=%b pin %0d: pad_o=%b pad_oe=%b, expected %b %b",
             where,
             guard_override,
             instr_extest,
             tap_tlr,
             p,
             pad_o[p],
             pad_oe[p],
             expected_o,
             expected_oe
             ));
    end
    if (core_i !== pad_i) fail($sformatf("%s: core_i=%h, pad_i=%h", where, core_i, pad_i));
    combo_checked[{guard_override, instr_extest, tap_tlr}]++;
  endtask

  // Exhaustive table: every pin sees all 512 rows of its nine inputs (the
  // three shared selects and its own six data bits); pin p takes data row
  // (d + p) mod 64 so that neighbouring pins differ.
  localparam int DATA_ROWS = 64;
  bit row_seen[N_BIDIR][8*DATA_ROWS];

  task automatic exhaustive_table();
    logic [5:0] data;
    for (int sel = 0; sel < 8; sel++) begin
      for (int d = 0; d < DATA_ROWS; d++) begin
        @(negedge tck);
        {guard_override, instr_extest, tap_tlr} = 3'(sel);
        for (int p = 0; p < N_BIDIR; p++) begin
          data = 6'((d + p) % DATA_ROWS);
          {core_o[p], core_oe[p], upd_o[p], upd_oe[p], safe_o[p], safe_oe[p]} = data;
          row_seen[p][sel*DATA_ROWS+int'(data)] = 1'b1;
        end
        pad_i = random_pads();
        #1;
        check_pins("exhaustive");
      end
    end
    for (int p = 0; p < N_BIDIR; p++)
      for (int row = 0; row < 8 * DATA_ROWS; row++)
        if (!row_seen[p][row]) fail($sformatf("not covered: pin %0d table row %0d", p, row));
  endtask

  // core_i follows every pad_i bit alone, walking a one and a zero.
  task automatic walk_pad_i();
    for (int i = 0; i < N_PADS; i++) begin
      for (int level = 0; level < 2; level++) begin
        @(negedge tck);
        pad_i = level[0] ? ~(N_PADS'(1) << i) : (N_PADS'(1) << i);
        #1;
        check_pins("walking pad_i");
      end
    end
  endtask

  initial begin
    errors = 0;
    done   = 1'b0;

    exhaustive_table();
    walk_pad_i();

    // Every select combination in turn, with fresh data on every tck cycle.
    for (int combo = 0; combo < 8; combo++) begin
      @(negedge tck);
      {guard_override, instr_extest, tap_tlr} = 3'(combo);
      for (int v = 0; v < VECTORS_PER_SELECT; v++) begin
        @(negedge tck);
        randomize_data();
        #1;
        check_pins("table");
        // Data moves between edges; the pads follow at once.
        #2;
        randomize_data();
        #1;
        check_pins("data change");
      end
    end

    // Selects switching in random order and at random times, as the two
    // domains move them (tap_tlr entering reset mid-EXTEST, override
    // rising and falling), checked right after each change.
    for (int v = 0; v < 8 * VECTORS_PER_SELECT; v++) begin
      @(negedge tck);
      randomize_data();
      repeat (2 * $urandom_range(1, TCK_HALF / 2 - 1)) #1;
      case ($urandom_range(
          0, 2
      ))
        0: guard_override = ~guard_override;
        1: instr_extest = ~instr_extest;
        default: tap_tlr = ~tap_tlr;
      endcase
      #1;
      check_pins("select change");
    end

    for (int combo = 0; combo < 8; combo++)
    if (combo_checked[combo] == 0)
      fail($sformatf("not covered: override/extest/tlr = %03b", 3'(combo)));
    $display("[%s] done: %0d errors, %0d tck cycles", NAME, errors, cycles);
    done = 1'b1;
  end

endmodule

module tb_pad_mux;
  int seed = 0;
  bit done_default;
  bit done_small;
  bit done_wide;
  int errors_default;
  int errors_small;
  int errors_wide;

  tb_pad_mux_core #(
      .N_BIDIR(16),
      .N_IN(4),
      .NAME("N_BIDIR=16 N_IN=4")
  ) u_default (
      .done  (done_default),
      .errors(errors_default)
  );

  tb_pad_mux_core #(
      .N_BIDIR(3),
      .N_IN(0),
      .NAME("N_BIDIR=3 N_IN=0")
  ) u_small (
      .done  (done_small),
      .errors(errors_small)
  );

  tb_pad_mux_core #(
      .N_BIDIR(256),
      .N_IN(3),
      .NAME("N_BIDIR=256 N_IN=3")
  ) u_wide (
      .done  (done_wide),
      .errors(errors_wide)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_pad_mux: seed=%0d", seed);
    wait (done_default && done_small && done_wide);
    if (errors_default + errors_small + errors_wide == 0) begin
      $display("PASS tb_pad_mux seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_pad_mux seed=%0d: errors %0d, %0d, %0d", seed, errors_default,
             errors_small, errors_wide);
    end
  end

endmodule
