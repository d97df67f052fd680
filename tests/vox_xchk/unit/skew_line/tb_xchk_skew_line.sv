// Unit test of vox_xchk_skew_line at every SKEW from 0 to 7 side by side,
// against the specification's skew delay line section: a_dly at edge n is A
// at edge n - SKEW, and a_valid is high exactly when none of the edges
// n - SKEW .. n - 1 sampled rst_sys. Random A, rst_sys pulses in operation.

module tb_xchk_skew_line;

  localparam int N_PINS = 20;
  localparam int NUM_SKEWS = 8;
  localparam int NARROW_SKEW = 7;
  localparam int HIST_DEPTH = 16;
  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int RUN_CYCLES = 40000;
  localparam int RST_PCT_X10 = 8;
  localparam int RST_MAX_CYCLES = 12;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int MAX_FAIL_LINES = 40;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic [N_PINS-1:0] a_o = '0;
  logic [N_PINS-1:0] a_oe = '0;

  // Stimulus history, indexed by edge number modulo HIST_DEPTH: the inputs
  // each edge samples.
  logic [N_PINS-1:0] hist_o[HIST_DEPTH];
  logic [N_PINS-1:0] hist_oe[HIST_DEPTH];
  logic hist_rst[HIST_DEPTH];
  int edge_num = 0;  // number of the edge the present inputs are for
  int first_rst_edge = -1;
  int errors = 0;
  int checks_data[NUM_SKEWS];
  int checks_valid[NUM_SKEWS];
  int invalid_seen[NUM_SKEWS];
  int miss_data[NUM_SKEWS];
  int miss_valid[NUM_SKEWS];
  int narrow_checks = 0;
  event check_ev;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL edge=%0d %s", edge_num, msg);
  endtask

  // Model: is the compare at edge m valid for this SKEW (only once a reset
  // has been seen at an earlier edge)?
  function automatic bit model_valid(input int skew, input int m);
    for (int j = m - skew; j < m; j++) if (hist_rst[j%HIST_DEPTH]) return 1'b0;
    return 1'b1;
  endfunction

  for (genvar s = 0; s < NUM_SKEWS; s++) begin : g_skew
    wire [N_PINS-1:0] dly_o;
    wire [N_PINS-1:0] dly_oe;
    wire              valid;
    vox_xchk_skew_line #(
        .N_PINS(N_PINS),
        .SKEW  (s)
    ) u_dut (
        .clk_sys (clk_sys),
        .rst_sys (rst_sys),
        .a_o     (a_o),
        .a_oe    (a_oe),
        .a_dly_o (dly_o),
        .a_dly_oe(dly_oe),
        .a_valid (valid)
    );
    always @(check_ev) begin
      int src;
      if (edge_num - s >= 0) begin
        src = (edge_num - s) % HIST_DEPTH;
        checks_data[s]++;
        if (dly_o !== hist_o[src] || dly_oe !== hist_oe[src]) miss_data[s]++;
        if (dly_o !== hist_o[src] || dly_oe !== hist_oe[src])
          fail($sformatf(
               "SKEW %0d: a_dly o=%h oe=%h, model (A at edge %0d) o=%h oe=%h",
               s,
               dly_o,
               dly_oe,
               edge_num - s,
               hist_o[src],
               hist_oe[src]
               ));
      end
      if (first_rst_edge >= 0 && edge_num > first_rst_edge) begin
        checks_valid[s]++;
        if (!model_valid(s, edge_num)) invalid_seen[s]++;
        if (valid !== model_valid(s, edge_num)) miss_valid[s]++;
        if (valid !== model_valid(s, edge_num))
          fail($sformatf("SKEW %0d: a_valid=%b, model %b", s, valid, model_valid(s, edge_num)));
      end
    end
  end

  // A one-pin line at the largest SKEW: the narrowest legal width.
  wire narrow_dly_o;
  wire narrow_dly_oe;
  wire narrow_valid;
  vox_xchk_skew_line #(
      .N_PINS(1),
      .SKEW  (NARROW_SKEW)
  ) u_narrow (
      .clk_sys (clk_sys),
      .rst_sys (rst_sys),
      .a_o     (a_o[0]),
      .a_oe    (a_oe[0]),
      .a_dly_o (narrow_dly_o),
      .a_dly_oe(narrow_dly_oe),
      .a_valid (narrow_valid)
  );
  always @(check_ev) begin
    int src;
    if (edge_num >= NARROW_SKEW && first_rst_edge >= 0 && edge_num > first_rst_edge) begin
      src = (edge_num - NARROW_SKEW) % HIST_DEPTH;
      narrow_checks++;
      if (narrow_dly_o !== hist_o[src][0] || narrow_dly_oe !== hist_oe[src][0] ||
          narrow_valid !== model_valid(
              NARROW_SKEW, edge_num
          ))
        fail("one-pin line differs from the model");
    end
  end

  // One edge: inputs for edge edge_num are already driven; record them,
  // check the lines' outputs that this edge samples, then clock.
  task automatic tick();
    hist_o[edge_num%HIST_DEPTH]   = a_o;
    hist_oe[edge_num%HIST_DEPTH]  = a_oe;
    hist_rst[edge_num%HIST_DEPTH] = rst_sys;
    #(SETTLE);
    ->check_ev;
    #(CLK_HALF - SETTLE);
    if (rst_sys && first_rst_edge < 0) first_rst_edge = edge_num;
    clk_sys = 1'b1;
    #(CLK_HALF);
    clk_sys = 1'b0;
    edge_num++;
    if (edge_num > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", edge_num);
  endtask

  function automatic logic [N_PINS-1:0] rand_pins();
    logic [N_PINS-1:0] v;
    for (int p = 0; p < N_PINS; p++) v[p] = 1'($urandom_range(1));
    return v;
  endfunction

  int seed = 0;
  int rst_left = 0;
  int rst_pulses = 0;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_skew_line seed=%0d", seed);
    // Random A from the first edge (the data flops are not reset), reset
    // after a few edges of random state.
    for (int c = 0; c < RUN_CYCLES; c++) begin
      a_o  = rand_pins();
      a_oe = rand_pins();
      if (c == 3) rst_left = 2;
      if (c == 200) rst_left = 1;  // a one-edge pulse
      if (c == 400) rst_left = RST_MAX_CYCLES * 4;  // held long
      if (c == 900) rst_left = 1;
      if (c == 901 || c == 902) rst_left = 1;  // pulses one apart
      if (c > 1000 && rst_left == 0 && $urandom_range(999) < RST_PCT_X10)
        rst_left = $urandom_range(RST_MAX_CYCLES, 1);
      if (c >= 3) begin
        rst_sys = rst_left > 0;
        if (rst_left > 0) begin
          if (rst_left == 1) rst_pulses++;
          rst_left--;
        end
      end
      tick();
    end
    for (int s = 0; s < NUM_SKEWS; s++) begin
      if (checks_data[s] == 0 || checks_valid[s] == 0)
        fail($sformatf("SKEW %0d: nothing checked", s));
      if (s > 0 && invalid_seen[s] == 0) fail($sformatf("SKEW %0d: no invalid compare seen", s));
      $display(
          "FIGURE skew_line_skew%0d_delay_mismatches value=%0d/%0d valid_mismatches=%0d/%0d target=0",
          s, miss_data[s], checks_data[s], miss_valid[s], checks_valid[s]);
    end
    if (narrow_checks == 0) fail("one-pin line not checked");
    $display("FIGURE skew_line_resets_in_operation value=%0d target=>=10", rst_pulses);
    if (rst_pulses < 10) fail("too few resets in operation");
    if (errors == 0) $display("PASS tb_xchk_skew_line seed=%0d cycles=%0d", seed, edge_num);
    else $fatal(1, "FAIL tb_xchk_skew_line seed=%0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
