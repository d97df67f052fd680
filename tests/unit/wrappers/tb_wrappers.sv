// Unit test of the wrapper units vox_sync_bit (STAGES 2 and 3),
// vox_reset_sync (STAGES 2 and 3) and vox_regfile (DEPTH 4) against
// models written from the specification's Unit interfaces, Resets and
// Clock-domain crossings sections, checked on every time unit.

module tb_wrappers;

  // Each unit runs in its own process that advances time one unit at a step
  // and drives its own clock: a rising edge at offset 0 of each period, a
  // falling edge at CLK_HALF. Stimulus never changes at offset 0, so no input
  // changes at the time of a rising edge, and every check runs one time unit
  // after the last change it judges.
  localparam int CLK_PERIOD = 20;
  localparam int CLK_HALF = 10;
  localparam int SB_STAGES_A = 2;
  localparam int SB_STAGES_B = 3;
  localparam int RS_STAGES_A = 2;
  localparam int RS_STAGES_B = 3;
  localparam int RF_DEPTH = 4;
  localparam int RF_ADDR_WIDTH = 2;
  localparam int RF_WIDTH = 32;
  localparam int NUM_RANDOM_SEGMENTS = 60;
  localparam int SEGMENT_PERIODS_MAX = 300;
  localparam int LATENCY_TRIALS = 40;
  localparam int STOPPED_PERIODS = 25;
  localparam longint WATCHDOG_TIME = 64'd20_000_000;
  localparam int MAX_FAIL_LINES = 40;

  int errors = 0;
  int seed = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $time, msg);
  endtask

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int pick_pct();
    case ($urandom_range(
        4
    ))
      0: return 0;
      1: return 1;
      2: return 50;
      default: return $urandom_range(30);
    endcase
  endfunction

  initial begin
    #(WATCHDOG_TIME);
    $fatal(1, "FAIL watchdog: simulation time %0t without finishing", $time);
  end

  // ================================================================== sync_bit
  logic sb_clk = 1'b0;
  logic sb_d = 1'b0;
  wire  sb_q_a;
  wire  sb_q_b;

  vox_sync_bit #(
      .STAGES(SB_STAGES_A)
  ) u_sync_a (
      .clk(sb_clk),
      .d  (sb_d),
      .q  (sb_q_a)
  );

  vox_sync_bit #(
      .STAGES(SB_STAGES_B)
  ) u_sync_b (
      .clk(sb_clk),
      .d  (sb_d),
      .q  (sb_q_b)
  );

  // Model: STAGES flops in series, not reset. After STAGES rising edges q is
  // the d sampled STAGES - 1 edges before the latest one.
  logic sb_hist[$];
  int sb_edges = 0;
  logic sb_prev_a = 1'b0;
  logic sb_prev_b = 1'b0;
  int sb_checks = 0;
  int sb_changes_seen = 0;
  int sb_glitches = 0;
  int sb_stopped_toggles = 0;
  // Latency trials: edges from a change of d to the change of q.
  int sb_lat_edges = 0;
  int sb_lat_a = -1;
  int sb_lat_b = -1;
  bit sb_lat_on = 0;

  task automatic sb_check_one(input string name, input int stages, input logic q,
                              input logic q_prev, input bit edge_step);
    if (sb_edges >= stages && q !== sb_hist[stages-1])
      fail($sformatf(
           "sync_bit STAGES=%0d: q = %0b, expected d of %0d edges back = %0b",
           stages,
           q,
           stages,
           sb_hist[stages-1]
           ));
    if (sb_edges > 0 && q !== q_prev && !edge_step)
      fail($sformatf("sync_bit %s: q changed away from a clk rising edge", name));
  endtask

  task automatic sb_step(input bit clock_runs, input int toggle_pct, input int force_toggle_at,
                         input int offset);
    bit edge_step;
    edge_step = 0;
    if (offset == 0) begin
      if (clock_runs) begin
        sb_hist.push_front(sb_d);
        if (sb_hist.size() > 8) void'(sb_hist.pop_back());
        sb_edges++;
        if (sb_lat_on) sb_lat_edges++;
        sb_clk = 1'b1;
        edge_step = 1;
      end
    end else begin
      if (offset == CLK_HALF) sb_clk = 1'b0;
      if (offset == force_toggle_at || chance(toggle_pct)) begin
        sb_d = ~sb_d;
        if (!clock_runs) sb_stopped_toggles++;
      end
      // A latency trial counts the edges that follow its one change.
      if (offset == force_toggle_at) begin
        sb_lat_on = 1;
        sb_lat_edges = 0;
        sb_lat_a = -1;
        sb_lat_b = -1;
      end
    end
    #1;
    sb_checks++;
    sb_check_one("STAGES=2", SB_STAGES_A, sb_q_a, sb_prev_a, edge_step);
    sb_check_one("STAGES=3", SB_STAGES_B, sb_q_b, sb_prev_b, edge_step);
    if (sb_lat_on) begin
      if (sb_lat_a < 0 && sb_q_a === sb_d) sb_lat_a = sb_lat_edges;
      if (sb_lat_b < 0 && sb_q_b === sb_d) sb_lat_b = sb_lat_edges;
    end
    if (sb_q_a !== sb_prev_a) sb_changes_seen++;
    sb_prev_a = sb_q_a;
    sb_prev_b = sb_q_b;
  endtask

  task automatic sb_periods(input int count, input bit clock_runs, input int toggle_pct);
    for (int period = 0; period < count; period++)
      for (int offset = 0; offset < CLK_PERIOD; offset++)
        sb_step(clock_runs, toggle_pct, -1, offset);
  endtask

  // A change of a stable d reaches q on exactly the STAGES-th rising edge,
  // wherever in the period it lands.
  task automatic sb_latency_trial(input int change_at);
    sb_periods(SB_STAGES_B + 2, 1, 0);
    for (int offset = 0; offset < CLK_PERIOD; offset++) sb_step(1, 0, change_at, offset);
    sb_periods(SB_STAGES_B + 2, 1, 0);
    sb_lat_on = 0;
    if (sb_lat_a != SB_STAGES_A)
      fail($sformatf(
           "sync_bit STAGES=%0d: change at offset %0d reached q after %0d edges",
           SB_STAGES_A,
           change_at,
           sb_lat_a
           ));
    if (sb_lat_b != SB_STAGES_B)
      fail($sformatf(
           "sync_bit STAGES=%0d: change at offset %0d reached q after %0d edges",
           SB_STAGES_B,
           change_at,
           sb_lat_b
           ));
  endtask

  task automatic sb_test();
    // Random power-up contents: nothing is checked until STAGES edges.
    sb_periods(SB_STAGES_B + 1, 1, 0);
    for (int trial = 0; trial < LATENCY_TRIALS; trial++)
      sb_latency_trial(trial < CLK_PERIOD - 1 ? trial + 1 : $urandom_range(CLK_PERIOD - 1, 1));
    // Clock stopped: q holds whatever d does, then resumes from what the
    // edges sample.
    sb_periods(STOPPED_PERIODS, 0, 20);
    sb_periods(SB_STAGES_B + 1, 1, 0);
    // Glitches: many changes per period; only the values at rising edges
    // may reach q.
    sb_periods(200, 1, 40);
    sb_glitches = 200;
    for (int segment = 0; segment < NUM_RANDOM_SEGMENTS; segment++)
      sb_periods($urandom_range(SEGMENT_PERIODS_MAX, 1), !chance(10), pick_pct());
  endtask

  // ================================================================== reset_sync
  logic rs_clk = 1'b0;
  logic rs_in = 1'b0;
  wire  rs_out_a;
  wire  rs_out_b;

  vox_reset_sync #(
      .STAGES(RS_STAGES_A)
  ) u_rst_sync_a (
      .clk    (rs_clk),
      .rst_in (rs_in),
      .rst_out(rs_out_a)
  );

  vox_reset_sync #(
      .STAGES(RS_STAGES_B)
  ) u_rst_sync_b (
      .clk    (rs_clk),
      .rst_in (rs_in),
      .rst_out(rs_out_b)
  );

  // Model: rst_out is 1 at once while rst_in is 1 and until STAGES rising
  // edges have passed with rst_in 0; STAGES edges with rst_in 0 also clear a
  // random power-up state.
  int   rs_edges_low = 0;
  bit   rs_asserted_ever = 0;
  logic rs_prev_a = 1'b0;
  logic rs_prev_b = 1'b0;
  int   rs_asserts = 0;
  int   rs_stopped_asserts = 0;
  int   rs_glitches = 0;
  int   rs_reasserts_mid = 0;
  int   rs_releases_a = 0;
  int   rs_releases_b = 0;
  int   rs_pulse_len = 0;

  task automatic rs_check_one(input int stages, input logic out, input logic out_prev,
                              input bit edge_step, input bit rise_step);
    logic expected;
    bit   known;
    known = 1;
    if (rs_in) expected = 1'b1;
    else if (rs_edges_low >= stages) expected = 1'b0;
    else if (rs_asserted_ever) expected = 1'b1;
    else known = 0;
    if (known && out !== expected)
      fail($sformatf(
           "reset_sync STAGES=%0d: rst_out = %0b, expected %0b (rst_in %0b, %0d edges since release)",
           stages,
           out,
           expected,
           rs_in,
           rs_edges_low
           ));
    // Assertion only with rst_in, release only on a clk rising edge.
    if ((rs_asserted_ever || rs_edges_low >= stages) && out === 1'b1 && out_prev === 1'b0 &&
        !rise_step)
      fail($sformatf("reset_sync STAGES=%0d: rst_out rose without rst_in rising", stages));
    if (out === 1'b0 && out_prev === 1'b1 && !edge_step)
      fail($sformatf("reset_sync STAGES=%0d: rst_out fell away from a clk rising edge", stages));
  endtask

  // One time unit. set_at / clear_at force rst_in at that offset.
  task automatic rs_step(input bit clock_runs, input int toggle_pct, input int set_at,
                         input int clear_at, input int offset);
    bit   edge_step;
    bit   rise_step;
    logic next_in;
    edge_step = 0;
    rise_step = 0;
    if (offset == 0) begin
      if (clock_runs) begin
        if (!rs_in && rs_edges_low < 1000) rs_edges_low++;
        rs_clk = 1'b1;
        edge_step = 1;
      end
    end else begin
      if (offset == CLK_HALF) rs_clk = 1'b0;
      next_in = rs_in;
      if (chance(toggle_pct)) next_in = ~rs_in;
      if (offset == set_at) next_in = 1'b1;
      if (offset == clear_at) next_in = 1'b0;
      if (next_in && !rs_in) begin
        rise_step = 1;
        rs_asserts++;
        if (!clock_runs) rs_stopped_asserts++;
        if (rs_asserted_ever && rs_edges_low > 0 && rs_edges_low < RS_STAGES_B) rs_reasserts_mid++;
        rs_asserted_ever = 1;
        rs_edges_low = 0;
        rs_pulse_len = 0;
      end
      if (!next_in && rs_in && rs_pulse_len < CLK_PERIOD) rs_glitches++;
      rs_in = next_in;
    end
    if (rs_in) rs_pulse_len++;
    #1;
    rs_check_one(RS_STAGES_A, rs_out_a, rs_prev_a, edge_step, rise_step);
    rs_check_one(RS_STAGES_B, rs_out_b, rs_prev_b, edge_step, rise_step);
    if (rs_prev_a === 1'b1 && rs_out_a === 1'b0 && rs_asserted_ever) rs_releases_a++;
    if (rs_prev_b === 1'b1 && rs_out_b === 1'b0 && rs_asserted_ever) rs_releases_b++;
    rs_prev_a = rs_out_a;
    rs_prev_b = rs_out_b;
  endtask

  task automatic rs_periods(input int count, input bit clock_runs, input int toggle_pct);
    for (int period = 0; period < count; period++)
      for (int offset = 0; offset < CLK_PERIOD; offset++)
        rs_step(clock_runs, toggle_pct, -1, -1, offset);
  endtask

  // One period with rst_in set and/or cleared at chosen offsets.
  task automatic rs_period_forced(input bit clock_runs, input int set_at, input int clear_at);
    for (int offset = 0; offset < CLK_PERIOD; offset++)
      rs_step(clock_runs, 0, set_at, clear_at, offset);
  endtask

  // Counts edges after rst_in falls until each rst_out falls.
  task automatic rs_expect_release(input string what);
    int edges;
    int fell_a;
    int fell_b;
    edges  = 0;
    fell_a = -1;
    fell_b = -1;
    for (int period = 0; period < RS_STAGES_B + 3; period++) begin
      for (int offset = 0; offset < CLK_PERIOD; offset++) begin
        if (offset == 0) edges++;
        rs_step(1, 0, -1, -1, offset);
        if (fell_a < 0 && rs_out_a === 1'b0) fell_a = edges;
        if (fell_b < 0 && rs_out_b === 1'b0) fell_b = edges;
      end
    end
    if (fell_a != RS_STAGES_A)
      fail($sformatf(
           "reset_sync STAGES=%0d, %s: released after %0d edges", RS_STAGES_A, what, fell_a));
    if (fell_b != RS_STAGES_B)
      fail($sformatf(
           "reset_sync STAGES=%0d, %s: released after %0d edges", RS_STAGES_B, what, fell_b));
  endtask

  task automatic rs_test();
    // Power-up with rst_in low from a random chain: clear after STAGES edges.
    rs_periods(RS_STAGES_B + 1, 1, 0);
    if (rs_out_a !== 1'b0 || rs_out_b !== 1'b0)
      fail("reset_sync: rst_out not 0 after STAGES edges with rst_in low from power-up");

    // Clock stopped: rst_out follows rst_in at once and holds after its
    // release until the clock runs again; then exactly STAGES edges.
    for (int trial = 0; trial < 8; trial++) begin
      rs_period_forced(0, $urandom_range(CLK_PERIOD - 1, 1), -1);
      rs_periods(STOPPED_PERIODS, 0, 0);
      rs_period_forced(0, -1, $urandom_range(CLK_PERIOD - 1, 1));
      rs_periods(STOPPED_PERIODS, 0, 0);
      rs_expect_release("clock stopped through the reset");
    end

    // Clock running: assert at every offset, hold 1 to 3 periods, release at
    // a random offset.
    for (int set_at = 1; set_at < CLK_PERIOD; set_at++) begin
      rs_period_forced(1, set_at, -1);
      rs_periods($urandom_range(2), 1, 0);
      rs_period_forced(1, -1, $urandom_range(CLK_PERIOD - 1, 1));
      rs_expect_release("clock running");
    end

    // Glitch: rst_in high for one time unit between two edges.
    for (int trial = 0; trial < 10; trial++) begin
      rs_period_forced(1, 4 + trial, 5 + trial);
      rs_expect_release("one-unit glitch");
    end

    // Re-assert mid-release after 1 .. STAGES-1 edges: rst_out never drops,
    // and the release count starts again.
    for (int edges_before = 1; edges_before < RS_STAGES_B; edges_before++) begin
      for (int trial = 0; trial < 4; trial++) begin
        rs_period_forced(1, 3, 7);
        rs_periods(edges_before - 1, 1, 0);
        rs_period_forced(1, $urandom_range(CLK_PERIOD - 1, 1), -1);
        if (rs_out_b !== 1'b1) fail("reset_sync STAGES=3: rst_out dropped on a mid-release");
        rs_period_forced(1, -1, $urandom_range(CLK_PERIOD - 1, 1));
        rs_expect_release("re-asserted mid-release");
      end
    end

    for (int segment = 0; segment < NUM_RANDOM_SEGMENTS; segment++)
      rs_periods($urandom_range(SEGMENT_PERIODS_MAX, 1), !chance(15), pick_pct());
  endtask

  // ================================================================== regfile
  logic rf_clk = 1'b0;
  logic rf_we = 1'b0;
  logic [RF_ADDR_WIDTH-1:0] rf_waddr = '0;
  logic [RF_WIDTH-1:0] rf_wdata = '0;
  logic [RF_ADDR_WIDTH-1:0] rf_raddr = '0;
  wire [RF_WIDTH-1:0] rf_rdata;

  vox_regfile #(
      .DEPTH     (RF_DEPTH),
      .ADDR_WIDTH(RF_ADDR_WIDTH),
      .WIDTH     (RF_WIDTH)
  ) u_regfile (
      .wclk (rf_clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  // Model: a write on a wclk rising edge with we = 1 stores wdata at waddr;
  // rdata is the entry at raddr at all times. Entries not yet written hold
  // random power-up contents and are not compared.
  logic [RF_WIDTH-1:0] rf_mem[RF_DEPTH];
  bit rf_known[RF_DEPTH];
  logic [RF_WIDTH-1:0] rf_prev_rdata = '0;
  // raddr as the previous check saw it; directed code may change raddr
  // between steps.
  logic [RF_ADDR_WIDTH-1:0] rf_prev_raddr = '0;
  bit rf_started = 0;
  int rf_writes[RF_DEPTH];
  int rf_compares = 0;
  int rf_stopped_reads = 0;
  int rf_read_during_write = 0;
  int rf_idle_churn = 0;

  // Stimulus percentages for the random segments.
  int rf_we_pct = 50;
  int rf_addr_pct = 10;
  int rf_raddr_pct = 10;

  task automatic rf_step(input bit clock_runs, input bit random_stim, input int offset);
    bit edge_hit_raddr;
    bit raddr_changed;
    edge_hit_raddr = 0;
    if (offset == 0) begin
      if (clock_runs) begin
        if (rf_we) begin
          if (rf_known[rf_waddr] && rf_waddr == rf_raddr && rf_mem[rf_waddr] != rf_wdata)
            rf_read_during_write++;
          rf_mem[rf_waddr]   = rf_wdata;
          rf_known[rf_waddr] = 1;
          rf_writes[rf_waddr]++;
          edge_hit_raddr = rf_waddr == rf_raddr;
        end
        rf_clk = 1'b1;
      end
    end else begin
      if (offset == CLK_HALF) rf_clk = 1'b0;
      if (random_stim) begin
        if (chance(rf_raddr_pct)) rf_raddr = RF_ADDR_WIDTH'($urandom);
        if (chance(rf_addr_pct)) rf_waddr = RF_ADDR_WIDTH'($urandom);
        if (chance(rf_addr_pct)) rf_wdata = $urandom;
        if (chance(rf_addr_pct)) rf_we = chance(rf_we_pct);
        if (!rf_we) rf_idle_churn++;
      end
    end
    raddr_changed = rf_raddr != rf_prev_raddr;
    if (raddr_changed && !clock_runs) rf_stopped_reads++;
    #1;
    if (rf_known[rf_raddr]) begin
      rf_compares++;
      if (rf_rdata !== rf_mem[rf_raddr])
        fail($sformatf(
             "regfile: rdata = %08h at raddr %0d, model holds %08h",
             rf_rdata,
             rf_raddr,
             rf_mem[rf_raddr]
             ));
    end
    if (rf_started && rf_rdata !== rf_prev_rdata && !raddr_changed && !edge_hit_raddr)
      fail($sformatf(
           "regfile: rdata changed %08h -> %08h with no raddr change and no write to it",
           rf_prev_rdata,
           rf_rdata
           ));
    rf_prev_rdata = rf_rdata;
    rf_prev_raddr = rf_raddr;
    rf_started = 1;
  endtask

  task automatic rf_periods(input int count, input bit clock_runs, input bit random_stim);
    for (int period = 0; period < count; period++)
      for (int offset = 0; offset < CLK_PERIOD; offset++) rf_step(clock_runs, random_stim, offset);
  endtask

  // Sets write inputs at offset 1 of the next period; the write lands on the
  // rising edge after it.
  task automatic rf_write(input int addr, input logic [RF_WIDTH-1:0] data);
    rf_step(1, 0, 0);
    rf_we = 1'b1;
    rf_waddr = RF_ADDR_WIDTH'(addr);
    rf_wdata = data;
    for (int offset = 1; offset < CLK_PERIOD; offset++) rf_step(1, 0, offset);
    rf_step(1, 0, 0);
    rf_we = 1'b0;
    for (int offset = 1; offset < CLK_PERIOD; offset++) rf_step(1, 0, offset);
  endtask

  // Sweeps raddr over every entry with the clock stopped, one entry a time
  // unit: the read is combinational.
  task automatic rf_sweep_stopped();
    for (int round = 0; round < 3; round++) begin
      for (int addr = 0; addr < RF_DEPTH; addr++) begin
        rf_raddr = RF_ADDR_WIDTH'(addr);
        rf_step(0, 0, 1 + addr);
      end
    end
  endtask

  task automatic rf_test();
    logic [RF_WIDTH-1:0] patterns[$];
    for (int addr = 0; addr < RF_DEPTH; addr++) begin
      rf_known[addr]  = 0;
      rf_writes[addr] = 0;
    end
    // Distinct contents in every entry, read back with the clock stopped.
    rf_raddr = '0;
    for (int addr = 0; addr < RF_DEPTH; addr++) rf_write(addr, 32'hC0DE_0000 + 32'(addr));
    rf_sweep_stopped();
    // Data patterns in every entry, each read back; the other entries must
    // keep their contents.
    patterns = '{32'h0000_0000, 32'hFFFF_FFFF, 32'hAAAA_AAAA, 32'h5555_5555};
    for (int bit_index = 0; bit_index < RF_WIDTH; bit_index++) begin
      patterns.push_back(32'h1 << bit_index);
      patterns.push_back(~(32'h1 << bit_index));
    end
    foreach (patterns[idx]) begin
      rf_raddr = RF_ADDR_WIDTH'(idx + 1);
      rf_write(idx % RF_DEPTH, patterns[idx]);
      rf_sweep_stopped();
    end
    // Read during write at the same address: old contents before the edge,
    // new contents from the edge on.
    for (int addr = 0; addr < RF_DEPTH; addr++) begin
      rf_raddr = RF_ADDR_WIDTH'(addr);
      rf_write(addr, ~rf_mem[addr]);
    end
    // we low: waddr and wdata churn and nothing is stored.
    rf_we_pct = 0;
    rf_addr_pct = 60;
    rf_raddr_pct = 30;
    rf_periods(300, 1, 1);
    // Random writes and reads at random times, clock sometimes stopped.
    for (int segment = 0; segment < NUM_RANDOM_SEGMENTS; segment++) begin
      rf_we_pct = pick_pct() + 20;
      rf_addr_pct = $urandom_range(60, 2);
      rf_raddr_pct = $urandom_range(60, 2);
      rf_periods($urandom_range(SEGMENT_PERIODS_MAX, 1), !chance(10), 1);
    end
  endtask

  // ================================================================== run
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_wrappers seed=%0d", seed);
    fork
      sb_test();
      rs_test();
      rf_test();
    join

    $display("COVER sync_bit checks=%0d q_changes=%0d stopped_toggles=%0d glitch_periods=%0d",
             sb_checks, sb_changes_seen, sb_stopped_toggles, sb_glitches);
    $display(
        "COVER reset_sync asserts=%0d stopped=%0d glitches=%0d mid_release=%0d releases=%0d/%0d",
        rs_asserts, rs_stopped_asserts, rs_glitches, rs_reasserts_mid, rs_releases_a,
        rs_releases_b);
    $display("COVER regfile writes=%0d/%0d/%0d/%0d compares=%0d stopped_reads=%0d rdw=%0d",
             rf_writes[0], rf_writes[1], rf_writes[2], rf_writes[3], rf_compares, rf_stopped_reads,
             rf_read_during_write);
    if (sb_changes_seen < 500 || sb_stopped_toggles < 20 || rs_asserts < 200 ||
        rs_stopped_asserts < 8 || rs_glitches < 10 || rs_reasserts_mid < 8 ||
        rs_releases_b < 50 || rf_writes[0] < 200 || rf_writes[1] < 200 || rf_writes[2] < 200 ||
        rf_writes[3] < 200 || rf_stopped_reads < 100 || rf_read_during_write < 20)
      fail("stimulus did not reach every situation often enough");
    if (errors == 0) begin
      $display("PASS tb_wrappers seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_wrappers seed=%0d: %0d errors", seed, errors);
    end
  end

endmodule
