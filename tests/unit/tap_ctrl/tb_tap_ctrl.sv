// Unit test of vox_scan_tap_ctrl against the specification's TAP next-state
// table: every state under both TMS values (next state and the tlr_next
// decode), five-TMS reset from every state, trst_n in every state with tck
// running or stopped high or low, random TMS.

module tb_tap_ctrl;
  import tck_tb_pkg::*;

  localparam int TCK_HALF = 50;  // edges on multiples of 50 time units
  localparam int RANDOM_CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int TMS_RESET_EDGES = 5;

  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  // Cleared to stop tck at its present level; edges stay on the same grid.
  bit tck_running = 1'b1;

  wire [3:0] state;
  wire tlr;
  wire tlr_next;
  wire capture_dr;
  wire shift_dr;
  wire update_dr;
  wire capture_ir;
  wire shift_ir;
  wire update_ir;
  wire tck_activity;

  vox_scan_tap_ctrl u_dut (
      .tck         (tck),
      .trst_n      (trst_n),
      .tms         (tms),
      .state       (state),
      .tlr         (tlr),
      .tlr_next    (tlr_next),
      .capture_dr  (capture_dr),
      .shift_dr    (shift_dr),
      .update_dr   (update_dr),
      .capture_ir  (capture_ir),
      .shift_ir    (shift_ir),
      .update_ir   (update_ir),
      .tck_activity(tck_activity)
  );

  int errors = 0;
  int seed = 0;
  int cycles = 0;
  bit pair_seen[16][2];
  // tlr_next checked between edges in each state for each tms value.
  bit tlr_next_seen[16][2];
  // tlr_next checked under trst_n for tms = 0 and 1.
  bit tlr_next_trst_seen[2];
  bit five_ones_seen[16];
  // trst_n per state: [0] tck running, [1] stopped high, [2] stopped low.
  bit trst_seen[16][3];

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $realtime, msg);
  endtask

  // TCK generator; the watchdog counts time, so a stopped clock cannot hang it.
  always begin
    repeat (TCK_HALF) #1;
    if (tck_running) tck = ~tck;
  end

  always @(posedge tck) cycles++;

  initial begin
    #(2 * TCK_HALF * WATCHDOG_CYCLES);
    $fatal(1, "FAIL watchdog: %0d tck periods without finishing", WATCHDOG_CYCLES);
  end

  // Reference controller from the specification's next-state table.
  logic [3:0] ref_state = TAP_RESET;
  logic ref_activity = 1'b0;
  bit ref_valid = 1'b0;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ref_state <= TAP_RESET;
      ref_activity <= 1'b0;
      ref_valid <= 1'b1;
    end else begin
      ref_state <= tap_next(ref_state, tms);
      ref_activity <= ~ref_activity;
    end
  end

  // Compare every output with the reference between edges (samples sit on
  // odd times, edges and asynchronous inputs on even times).
  task automatic check_outputs(input string where);
    if (state !== ref_state)
      fail($sformatf(
           "%s: state %s (%h), expected %s (%h)",
           where,
           tap_name(
               state
           ),
           state,
           tap_name(
               ref_state
           ),
           ref_state
           ));
    if (tlr !== (ref_state == TAP_RESET))
      fail($sformatf("%s: tlr=%b, expected %b", where, tlr, ref_state == TAP_RESET));
    if (tlr_next !== (tap_next(ref_state, tms) == TAP_RESET))
      fail($sformatf(
           "%s: tlr_next=%b in %s with tms=%b, expected %b",
           where,
           tlr_next,
           tap_name(
               ref_state
           ),
           tms,
           tap_next(
               ref_state, tms
           ) == TAP_RESET
           ));
    if (capture_dr !== (ref_state == TAP_CAPTURE_DR))
      fail($sformatf("%s: capture_dr=%b in %s", where, capture_dr, tap_name(ref_state)));
    if (shift_dr !== (ref_state == TAP_SHIFT_DR))
      fail($sformatf("%s: shift_dr=%b in %s", where, shift_dr, tap_name(ref_state)));
    if (update_dr !== (ref_state == TAP_UPDATE_DR))
      fail($sformatf("%s: update_dr=%b in %s", where, update_dr, tap_name(ref_state)));
    if (capture_ir !== (ref_state == TAP_CAPTURE_IR))
      fail($sformatf("%s: capture_ir=%b in %s", where, capture_ir, tap_name(ref_state)));
    if (shift_ir !== (ref_state == TAP_SHIFT_IR))
      fail($sformatf("%s: shift_ir=%b in %s", where, shift_ir, tap_name(ref_state)));
    if (update_ir !== (ref_state == TAP_UPDATE_IR))
      fail($sformatf("%s: update_ir=%b in %s", where, update_ir, tap_name(ref_state)));
    if (tck_activity !== ref_activity)
      fail($sformatf("%s: tck_activity=%b, expected %b", where, tck_activity, ref_activity));
  endtask

  initial begin
    #5;
    forever begin
      if (ref_valid) check_outputs("sample");
      #10;
    end
  end

  // tck_activity must change on every rising edge while trst_n is high.
  always @(posedge tck) begin
    logic activity_before;
    activity_before = tck_activity;
    if (ref_valid && trst_n) begin
      #1;
      if (trst_n && tck_activity === activity_before)
        fail($sformatf("tck_activity did not toggle on a rising edge (stayed %b)", activity_before
             ));
    end
  end

  // Drive TMS on the falling edge so that it is stable at the rising edge.
  task automatic step(input logic tms_value);
    @(negedge tck);
    tms = tms_value;
    @(posedge tck);
    #1;
  endtask

  // Ends one time unit after the rising edge that enters target, so that a
  // caller acts inside target's own cycle. Already there: leave and return
  // (or take the self-loop) so that the timing is the same.
  task automatic goto_state(input logic [3:0] target);
    logic [31:0] path;
    int len;
    if (ref_state == target) begin
      if (tap_next(target, 1'b1) == target) step(1'b1);
      else if (tap_next(target, 1'b0) == target) step(1'b0);
      else step(1'b0);
    end
    len = tap_path(ref_state, target, path);
    for (int i = 0; i < len; i++) step(path[i]);
    if (ref_state != target) fail($sformatf("testbench could not reach %s", tap_name(target)));
  endtask

  // Called one time unit after a rising edge: wait to an even time strictly
  // inside this cycle's high phase, or inside its low phase.
  task automatic wait_inside_cycle(input bit high_phase);
    if (!high_phase) @(negedge tck);
    repeat (inside_phase(TCK_HALF) - (high_phase ? 1 : 0)) #1;
  endtask

  task automatic check_in_reset(input string where);
    if (state !== TAP_RESET || tlr !== 1'b1 || tck_activity !== 1'b0)
      fail($sformatf(
           "%s: state=%s tlr=%b tck_activity=%b, expected Test-Logic-Reset, 1, 0",
           where,
           tap_name(
               state
           ),
           tlr,
           tck_activity
           ));
    // Test-Logic-Reset stays on tms = 1 and goes to Run-Test/Idle on 0, so
    // the next-state decode equals tms, with or without trst_n.
    if (tlr_next !== tms)
      fail($sformatf("%s: tlr_next=%b in Test-Logic-Reset with tms=%b", where, tlr_next, tms));
    else if (!trst_n) tlr_next_trst_seen[tms] = 1'b1;
  endtask

  // Called between edges, at an odd time, with the controller in the given
  // state: tlr_next for tms = 0 and tms = 1, against the next-state table.
  // Only two table entries lead to Test-Logic-Reset, both on tms = 1: from
  // Test-Logic-Reset itself and from Select-IR.
  task automatic check_tlr_next_in_state(input logic [3:0] in_state);
    logic saved_tms;
    logic expected;
    saved_tms = tms;
    for (int t = 0; t < 2; t++) begin
      #1;
      tms = t[0];
      #1;
      expected = t[0] && (in_state == TAP_RESET || in_state == TAP_SELECT_IR);
      if (expected !== (tap_next(in_state, t[0]) == TAP_RESET))
        $fatal(1, "FAIL testbench: Test-Logic-Reset entries disagree with the next-state table");
      if (state !== in_state) fail($sformatf("tlr_next check: not in %s", tap_name(in_state)));
      else if (tlr_next !== expected)
        fail($sformatf(
             "tlr_next=%b in %s with tms=%0d between edges, expected %b",
             tlr_next,
             tap_name(
                 in_state
             ),
             t,
             expected
             ));
      else tlr_next_seen[in_state][t] = 1'b1;
    end
    #1;
    tms = saved_tms;
    #1;
  endtask

  // trst_n asserted strictly between edges, inside the present state's
  // cycle, with tck running: the reset is checked one time unit later, then
  // held across some edges with random TMS, and released between edges.
  task automatic trst_running(input bit high_phase, input string where);
    int hold_edges;
    wait_inside_cycle(high_phase);
    trst_n = 1'b0;
    #1;
    check_in_reset($sformatf("%s, at assertion", where));
    hold_edges = $urandom_range(0, 3);
    for (int i = 0; i < hold_edges; i++) begin
      @(negedge tck);
      tms = 1'($urandom_range(0, 1));
      @(posedge tck);
      #1;
      check_in_reset($sformatf("%s, held across an edge", where));
    end
    if ($urandom_range(0, 1) != 0) @(posedge tck);
    else @(negedge tck);
    repeat (inside_phase(TCK_HALF)) #1;
    trst_n = 1'b1;
  endtask

  // trst_n with tck stopped at the given level in the present state: no
  // edge comes while it is asserted or released, so only the asynchronous
  // reset can act. Checks sit one unit after each change; changes stay on
  // even times. The clock then resumes on its grid and the controller must
  // hold Test-Logic-Reset on TMS = 1 and leave it on TMS = 0.
  task automatic trst_stopped(input logic level, input string where);
    if (!level) @(negedge tck);
    tck_running = 1'b0;
    repeat (2 * TCK_HALF + inside_phase(TCK_HALF) - (level ? 1 : 0)) #1;
    if (tck !== level) fail($sformatf("%s: testbench clock did not stop at %b", where, level));
    trst_n = 1'b0;
    #1;
    check_in_reset($sformatf("%s, at assertion", where));
    // Both tms values under trst_n with no edge: the decode follows tms.
    #1;
    tms = 1'b0;
    #1;
    check_in_reset($sformatf("%s, tms=0 under trst_n", where));
    #1;
    tms = 1'b1;
    #1;
    check_in_reset($sformatf("%s, tms=1 under trst_n", where));
    repeat (2 * TCK_HALF * $urandom_range(1, 3) - 1) #1;
    #1;
    check_in_reset($sformatf("%s, held", where));
    #1;
    trst_n = 1'b1;
    #1;
    check_in_reset($sformatf("%s, just after release", where));
    repeat (2 * TCK_HALF * $urandom_range(1, 3) - 1) #1;
    #1;
    check_in_reset($sformatf("%s, after release", where));
    #1;
    tms = 1'b1;
    // Restart at an even time that is not on the edge grid.
    repeat ((TCK_HALF + 20 - ($time % TCK_HALF)) % TCK_HALF) #1;
    tck_running = 1'b1;
    step(1'b1);
    if (state !== TAP_RESET || tlr !== 1'b1)
      fail($sformatf("%s: tms=1 after restart left state=%s tlr=%b", where, tap_name(state), tlr));
    step(1'b0);
    if (state !== TAP_RUN_IDLE || tlr !== 1'b0)
      fail($sformatf("%s: tms=0 after restart left state=%s tlr=%b", where, tap_name(state), tlr));
  endtask

  initial begin
    logic [3:0] expected;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_tap_ctrl: seed=%0d", seed);

    // Random power-up state: five rising edges with TMS = 1 reach
    // Test-Logic-Reset from it without trst_n.
    tms = 1'b1;
    repeat (TMS_RESET_EDGES) @(posedge tck);
    #1;
    if (state !== TAP_RESET || tlr !== 1'b1)
      fail($sformatf(
           "five tms=1 edges from the power-up state ended in %s, tlr=%b", tap_name(state), tlr));

    // Power-up reset with the clock running.
    @(negedge tck);
    #4 trst_n = 1'b0;
    #(2 * TCK_HALF) trst_n = 1'b1;

    // Every state under TMS = 0 and TMS = 1, against the literal table.
    for (int s = 0; s < 16; s++) begin
      for (int t = 0; t < 2; t++) begin
        goto_state(4'(s));
        check_tlr_next_in_state(4'(s));
        expected = tap_next(4'(s), t[0]);
        step(t[0]);
        if (state !== expected)
          fail($sformatf(
               "from %s with tms=%0d: got %s, expected %s",
               tap_name(
                   4'(s)
               ),
               t,
               tap_name(
                   state
               ),
               tap_name(
                   expected
               )
               ));
        else pair_seen[s][t] = 1'b1;
      end
    end

    // Five rising edges with TMS = 1 reach Test-Logic-Reset from every state,
    // and stay there on more.
    for (int s = 0; s < 16; s++) begin
      goto_state(4'(s));
      for (int i = 0; i < TMS_RESET_EDGES; i++) step(1'b1);
      if (state !== TAP_RESET || tlr !== 1'b1)
        fail($sformatf(
             "five tms=1 edges from %s ended in %s, tlr=%b", tap_name(4'(s)), tap_name(state), tlr
             ));
      else five_ones_seen[s] = 1'b1;
      step(1'b1);
      if (state !== TAP_RESET) fail("Test-Logic-Reset did not hold on tms=1");
      step(1'b0);
    end

    // trst_n in every state: asserted in the high and in the low phase with
    // tck running, and with tck stopped high and stopped low.
    for (int s = 0; s < 16; s++) begin
      goto_state(4'(s));
      trst_running(1'b1, $sformatf("trst_n in %s, high phase", tap_name(4'(s))));
      goto_state(4'(s));
      trst_running(1'b0, $sformatf("trst_n in %s, low phase", tap_name(4'(s))));
      trst_seen[s][0] = 1'b1;
      goto_state(4'(s));
      trst_stopped(1'b1, $sformatf("trst_n in %s, tck stopped high", tap_name(4'(s))));
      trst_seen[s][1] = 1'b1;
      goto_state(4'(s));
      trst_stopped(1'b0, $sformatf("trst_n in %s, tck stopped low", tap_name(4'(s))));
      trst_seen[s][2] = 1'b1;
    end

    // Random TMS streams on the run's seed, with trst_n now and then.
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      int bias;
      bias = (i / 500) % 3;  // phases leaning to 0, to 1, and even
      case (bias)
        0: step($urandom_range(0, 3) == 0);
        1: step($urandom_range(0, 3) != 0);
        default: step(1'($urandom_range(0, 1)));
      endcase
      if ($urandom_range(0, 199) == 0) trst_running($urandom_range(0, 1) != 0, "random trst_n");
    end

    for (int s = 0; s < 16; s++) begin
      for (int t = 0; t < 2; t++)
      if (!pair_seen[s][t]) fail($sformatf("not covered: %s with tms=%0d", tap_name(4'(s)), t));
      if (!five_ones_seen[s]) fail($sformatf("not covered: five tms=1 from %s", tap_name(4'(s))));
      for (int t = 0; t < 2; t++)
      if (!tlr_next_seen[s][t])
        fail($sformatf("not covered: tlr_next in %s with tms=%0d", tap_name(4'(s)), t));
      for (int k = 0; k < 3; k++)
      if (!trst_seen[s][k])
        fail($sformatf("not covered: trst_n case %0d in %s", k, tap_name(4'(s))));
    end

    for (int t = 0; t < 2; t++)
    if (!tlr_next_trst_seen[t])
      fail($sformatf("not covered: tlr_next under trst_n with tms=%0d", t));
    if (errors == 0) begin
      $display("PASS tb_tap_ctrl seed=%0d cycles=%0d", seed, cycles);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_tap_ctrl seed=%0d: %0d errors", seed, errors);
    end
  end

endmodule
