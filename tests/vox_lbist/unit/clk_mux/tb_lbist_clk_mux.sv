// vox_clk_mux from its specification, as a black box. +case=random: epochs
// of random clock modes (running at a random half-period and phase, stopped
// high, stopped low) and select changes once sel_done reports the last one:
// every output high or low phase at least the shorter input half-period,
// sel_done within its bound, and after it the output equal to the selected
// clock. +case=pending: a forced side whose clock falls once just before a
// select change, then runs.

module tb_lbist_clk_mux;

  localparam int STOP_CYCLES = 16;
  localparam int CLK_HALF = 5;  // clk_ref period 10 time units
  localparam int EPOCHS = 400;
  localparam int MIN_HALF = 2 * 2 * CLK_HALF;  // clocks at most clk_ref / 4
  // Running clocks stay faster than one edge per STOP_CYCLES clk_ref cycles
  // (a slower one counts as stopped: the specification's limit).
  localparam int MAX_HALF = 12 * 2 * CLK_HALF;

  logic clk_ref = 1'b0;
  logic rst_ref = 1'b1;
  logic clk0 = 1'b0, clk1 = 1'b0;
  logic sel = 1'b0;
  wire clk_out, sel_done;

  vox_clk_mux #(
      .STOP_CYCLES(STOP_CYCLES)
  ) u_dut (
      .clk_ref (clk_ref),
      .rst_ref (rst_ref),
      .clk0    (clk0),
      .clk1    (clk1),
      .sel     (sel),
      .clk_out (clk_out),
      .sel_done(sel_done)
  );

  always #CLK_HALF clk_ref = ~clk_ref;

  int errors = 0;
  int cycles = 0;
  always @(posedge clk_ref) cycles <= cycles + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) $display("FAIL t=%0t %s", $time, msg);
  endtask

  // ---------------------------------------------------------------- clocks
  // mode 0 stopped low, 1 stopped high, 2 running with half-period half_i.
  int mode0 = 0, mode1 = 0;
  int half0 = 20, half1 = 20;
  int gen0 = 0, gen1 = 0;  // bumped at each mode change

  task automatic run_clock0();
    forever begin
      int g;
      g = gen0;
      if (mode0 == 2) begin
        #half0;
        if (g == gen0 && mode0 == 2) clk0 = ~clk0;
      end else begin
        clk0 = (mode0 == 1);
        wait (gen0 != g);
      end
    end
  endtask
  task automatic run_clock1();
    forever begin
      int g;
      g = gen1;
      if (mode1 == 2) begin
        #half1;
        if (g == gen1 && mode1 == 2) clk1 = ~clk1;
      end else begin
        clk1 = (mode1 == 1);
        wait (gen1 != g);
      end
    end
  endtask
  initial run_clock0();
  initial run_clock1();

  // ---------------------------------------------------------------- output checks
  // Shortest phase allowed: the shorter half-period of the clocks running in
  // this epoch and the one before.
  // A phase that ends at an edge of neither input ends by the stopped-clock
  // escape: a kill ends a high phase of at least STOP_CYCLES - 3 cycles; a
  // force starts a high phase after a low phase of at least 6 clk_ref
  // cycles (the off count, the grant and the force flop).
  int  allowed_min = MIN_HALF;
  bit  pulse_check = 1'b0;
  time last_change = 0;
  time clk0_change = 0, clk1_change = 0;
  int n_phases = 0;
  int min_phase = 1 << 30;
  int n_forced_low = 0;
  bit started_by_escape = 1'b0;
  int min_forced_low = 1 << 30;
  always @(posedge clk0 or negedge clk0) clk0_change = $time;
  always @(posedge clk1 or negedge clk1) clk1_change = $time;
  always @(clk_out) begin
    time len;
    bit  escape;
    #0;
    len = $time - last_change;
    escape = ($time != clk0_change) && ($time != clk1_change);
    if (pulse_check) begin
      n_phases++;
      if (escape && clk_out) begin
        n_forced_low++;
        if (len < min_forced_low) min_forced_low = int'(len);
        if (len < 6 * 2 * CLK_HALF)
          fail($sformatf("clk_out low phase of %0t before a forced edge", len));
      end else if (escape) begin
        if (len < (STOP_CYCLES - 3) * 2 * CLK_HALF)
          fail($sformatf("clk_out high phase of %0t ended by a kill", len));
      end else if (!started_by_escape) begin
        // A forced high phase lasts as long as its clock stays high.
        if (len < min_phase) min_phase = int'(len);
        if (len < allowed_min)
          fail($sformatf(
               "clk_out %s phase of %0t, shorter than %0d",
               clk_out ? "low" : "high",
               len,
               allowed_min
               ));
      end
    end
    last_change = $time;
    started_by_escape = escape;
  end

  // After sel_done reports the select: clk_out follows the selected clock.
  bit follow_check = 1'b0;
  int follow_errors = 0;
  always @(clk_out or clk0 or clk1) begin
    #0;
    if (follow_check && clk_out !== (sel ? clk1 : clk0)) begin
      follow_errors++;
      if (follow_errors <= 5)
        fail($sformatf(
             "clk_out %b differs from the selected clock %0d (%b) after sel_done",
             clk_out,
             sel,
             sel ? clk1 : clk0
             ));
    end
  end

  // ---------------------------------------------------------------- driver
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk_ref);
  endtask

  // sel_done reporting sel, within the bound for the current clocks.
  int max_done = 0;
  task automatic wait_done_for_sel(input int bound);
    int waited = 0;
    while (!(sel_done) && waited <= bound) begin
      @(negedge clk_ref);
      waited++;
    end
    if (waited > bound) fail($sformatf("sel_done not within %0d cycles (sel %0d)", bound, sel));
    if (waited > max_done) max_done = waited;
  endtask

  function automatic int done_bound();
    // A running clock switches by its falling edges (a few periods of the
    // slower one), a stopped one after STOP_CYCLES + 3; sel_done 2 later.
    int slow;
    slow = 0;
    if (mode0 == 2 && half0 > slow) slow = half0;
    if (mode1 == 2 && half1 > slow) slow = half1;
    return (4 * 2 * slow) / (2 * CLK_HALF) + 2 * (STOP_CYCLES + 3) + 8;
  endfunction

  task automatic set_modes(input int m0, input int h0, input int m1, input int h1);
    int prev_min;
    prev_min = 1 << 30;
    if (mode0 == 2 && half0 < prev_min) prev_min = half0;
    if (mode1 == 2 && half1 < prev_min) prev_min = half1;
    mode0 = m0;
    half0 = h0;
    mode1 = m1;
    half1 = h1;
    allowed_min = prev_min;
    if (mode0 == 2 && half0 < allowed_min) allowed_min = half0;
    if (mode1 == 2 && half1 < allowed_min) allowed_min = half1;
    if (allowed_min > (STOP_CYCLES - 3) * 2 * CLK_HALF)
      allowed_min = (STOP_CYCLES - 3) * 2 * CLK_HALF;
    gen0++;
    gen1++;
  endtask

  function automatic int rand_half();
    return ($urandom_range(3) == 0) ? $urandom_range(MAX_HALF, 60) : $urandom_range(60, MIN_HALF);
  endfunction

  // Cycles after a mode change before the select may change: three periods
  // of the slowest running clock plus the stop detection, so that no restart
  // falls inside a switch (the specification's one limit).
  function automatic int settle_cycles();
    int slow;
    slow = 0;
    if (mode0 == 2 && half0 > slow) slow = half0;
    if (mode1 == 2 && half1 > slow) slow = half1;
    return (6 * slow) / (2 * CLK_HALF) + STOP_CYCLES + 10;
  endfunction

  task automatic case_random();
    int switches = 0;
    for (int e = 0; e < EPOCHS; e++) begin
      int m0, m1;
      // New clock modes, random phase (a random wait before they apply).
      follow_check = 1'b0;
      #($urandom_range(2 * CLK_HALF * 3));
      m0 = $urandom_range(2);
      m1 = $urandom_range(2);
      set_modes(m0, rand_half(), m1, rand_half());
      wait_cycles(settle_cycles());
      follow_check = 1'b1;
      // Switch (sel_done is high here: the last switch completed).
      if (!sel_done) fail("sel_done low before a select change");
      @(negedge clk_ref);
      follow_check = 1'b0;
      sel = ~sel;
      switches++;
      wait_cycles(2);
      wait_done_for_sel(done_bound());
      // One more clk_ref cycle for the done edge, then clk_out follows.
      wait_cycles(1);
      follow_check = 1'b1;
      wait_cycles(STOP_CYCLES + 10);
    end
    $display(
        "FIGURE unit_clk_mux_switches value=%0d, longest sel_done wait %0d cycles, shortest phase %0d (min half %0d) target=all within bound",
        switches, max_done, min_phase, MIN_HALF);
  endtask

  // A side forced on (its clock stopped high), the clock falls once, the
  // select changes with sel_done high, then the old clock runs: the output
  // must follow the new side only.
  task automatic case_pending();
    for (int i = 0; i < 20; i++) begin
      int d;
      follow_check = 1'b0;
      // Side 1 selected with clk0 stopped high: side 0 is killed (its enable
      // and first stage cleared).
      set_modes(1, 20, 0, 20);
      wait_cycles(settle_cycles());
      if (!sel) begin
        sel = 1'b1;
        wait_cycles(2);
        wait_done_for_sel(done_bound());
      end
      wait_cycles(3 * STOP_CYCLES);
      // Side 0 selected again, clk0 still stopped high: forced on.
      sel = 1'b0;
      wait_cycles(2);
      wait_done_for_sel(done_bound());
      wait_cycles(10);
      // One falling edge of clk0 (the first stage takes a 1), then the select
      // changes d cycles later, with sel_done high and clk0 no longer seen
      // stopped; clk0 starts again after sel_done reports side 1 and before
      // it counts as stopped (its first falling edge 4 cycles after sel_done,
      // outside the 3-cycle window of side 1's force).
      d = $urandom_range(6, 4);
      set_modes(0, 20, 0, 20);
      wait_cycles(d);
      if (!sel_done) fail("sel_done low before the select change");
      sel = 1'b1;
      wait_cycles(2);
      wait_done_for_sel(done_bound());
      wait_cycles(1);
      follow_check = 1'b1;
      // clk0 runs again: clk_out must stay with clk1 (stopped low).
      set_modes(2, 2 * CLK_HALF * 2, 0, 20);
      wait_cycles(200);
    end
  endtask

  string case_name;
  int seed;
  initial begin
    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // Random initial clock-side state, both clocks stopped low through rst_ref
    // and the stop detection (the bound checker asserts break-before-make from
    // the first rst_ref edge on, while running clocks would still be settling
    // the unreset falling-edge flops), then running.
    set_modes(0, 20, 0, 20);
    wait_cycles(20);
    rst_ref = 1'b0;
    wait_cycles(2 * STOP_CYCLES + 10);
    wait_done_for_sel(done_bound());
    set_modes(2, $urandom_range(40, MIN_HALF), 2, $urandom_range(40, MIN_HALF));
    wait_cycles(settle_cycles());
    pulse_check = 1'b1;
    wait_cycles(1);
    follow_check = 1'b1;
    wait_cycles(50);
    case (case_name)
      "random":  case_random();
      "pending": case_pending();
      default:   fail({"unknown case ", case_name});
    endcase
    $display("FIGURE unit_clk_mux_%s_phases value=%0d, shortest %0d target=>=%0d", case_name,
             n_phases, min_phase, MIN_HALF);
    $display("FIGURE unit_clk_mux_%s_low_before_force value=%0d phases, shortest %0d target=>=%0d",
             case_name, n_forced_low, min_forced_low, 6 * 2 * CLK_HALF);
    if (errors == 0) $display("PASS tb_lbist_clk_mux case=%s seed=%0d", case_name, seed);
    else $display("FAIL tb_lbist_clk_mux case=%s seed=%0d errors=%0d", case_name, seed, errors);
    $finish;
  end

endmodule
