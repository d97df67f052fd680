// Unit test of the common record arbiter vox_evt_arb against doc/vox_common.rst
// (Record arbiter): a cycle model of the fixed-priority output register and
// the ready rule, a scoreboard for loss, duplication and per-input order,
// directed priority cases, random traffic with rst_sys in operation, a probe
// for paths from the inputs to the flop outputs, and the one-record-a-cycle
// figure. One core, four parameter sets (N_IN = 3, 1, 2 and 8).

module tb_vox_evt_arb_core #(
    parameter int N_IN = 3,
    parameter NAME = "N_IN=3"
) (
    output bit done,
    output int errors
);

  localparam int CLK_HALF = 5;
  // Inputs and sink are perturbed this long after a rising edge and restored
  // PROBE_HOLD later, well before the falling edge.
  localparam int PROBE_AT = 2;
  localparam int PROBE_HOLD = 1;
  localparam int RST_MIN_CYCLES = 1;
  localparam int RST_MAX_CYCLES = 12;
  localparam int NUM_SEGMENTS = 160;
  localparam int SEGMENT_CYCLES_MIN = 300;
  localparam int SEGMENT_CYCLES_MAX = 2500;
  localparam int STALL_STRETCH_MIN = 50;
  localparam int STALL_STRETCH_MAX = 400;
  localparam int READY_BURST_MAX = 12;
  localparam int FILL_CYCLES = 16;
  localparam int RATE_WINDOW = 20000;
  localparam real RATE_TARGET = 1.0;
  localparam int DRAIN_CYCLES_MAX = 2000;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int MAX_FAIL_LINES = 40;

  localparam int SINK_ALWAYS = 0;
  localparam int SINK_STRETCHES = 1;
  localparam int SINK_RANDOM = 2;
  localparam int SINK_DIRECTED = 3;

  // ------------------------------------------------------------------ DUT
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;  // asserted at power-up
  logic [N_IN-1:0] src_valid = '0;
  logic [31:0] src_data[N_IN];
  logic sink_ready = 1'b0;
  // What the DUT sees: the driven values, or a probe's perturbation.
  logic probe_active = 1'b0;
  logic [N_IN-1:0] probe_valid = '0;
  logic [32*N_IN-1:0] probe_data = '0;
  logic probe_ready = 1'b0;
  logic [32*N_IN-1:0] src_data_flat;
  wire [N_IN-1:0] dut_s_valid = probe_active ? probe_valid : src_valid;
  wire [32*N_IN-1:0] dut_s_data = probe_active ? probe_data : src_data_flat;
  wire dut_m_ready = probe_active ? probe_ready : sink_ready;
  wire [N_IN-1:0] dut_ready;
  wire m_valid;
  wire [31:0] m_data;

  always_comb for (int src = 0; src < N_IN; src++) src_data_flat[32*src+:32] = src_data[src];

  vox_evt_arb #(
      .N_IN(N_IN)
  ) u_dut (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid(dut_s_valid),
      .s_ready(dut_ready),
      .s_data (dut_s_data),
      .m_valid(m_valid),
      .m_ready(dut_m_ready),
      .m_data (m_data)
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  // ------------------------------------------------------------------ bookkeeping
  int cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL %s t=%0t cycle=%0d %s", NAME, $time, cycles, msg);
  endtask

  // Records are a bijection of (input, sequence number): every record of a
  // run is distinct and every data bit toggles.
  int unsigned next_seq[N_IN];

  function automatic logic [31:0] make_record(input int src);
    logic [31:0] mix;
    mix = {src[3:0], next_seq[src][27:0]};
    next_seq[src]++;
    mix = mix ^ (mix >> 16);
    mix = mix * 32'h045d_9f3b;
    mix = mix ^ (mix >> 16);
    return mix;
  endfunction

  // ------------------------------------------------------------------ stimulus controls
  // Random sources: an idle input offers a record with start_pct a cycle,
  // and after a handshake the next one at once with b2b_pct. Directed
  // sources offer offer_q back to back. A source holds valid and data until
  // its handshake (the valid/ready rules).
  bit directed_mode = 1;
  int start_pct[N_IN];
  int b2b_pct[N_IN];
  logic [31:0] offer_q[N_IN][$];
  int sink_mode = SINK_DIRECTED;
  int sink_pct = 50;
  logic directed_ready = 1'b0;
  int stretch_left = 0;
  bit stretch_low = 0;

  // ------------------------------------------------------------------ model and scoreboard
  // The output register of the specification: load_slot = !m_valid ||
  // m_ready; with load_slot it loads m_valid = |s_valid and the data of the
  // lowest-numbered valid input, else it holds; rst_sys clears m_valid and
  // m_data. model_data_known is low where the specification leaves m_data
  // open (loaded with no valid input).
  bit model_known = 0;
  bit model_valid = 0;
  bit model_data_known = 0;
  logic [31:0] model_data = '0;
  bit model_after_reset = 0;
  int model_src = 0;
  logic [31:0] taken_q[N_IN][$];
  logic [31:0] delivered_log[$];
  bit rate_active = 0;
  int rate_cycles = 0;
  int rate_records = 0;

  int n_taken[N_IN];
  int n_delivered[N_IN];
  int n_conflicts = 0;
  int n_all_valid = 0;
  int n_stall_waiting = 0;
  int n_take_and_deliver = 0;
  int n_resets = 0;
  int n_resets_busy = 0;
  int n_void_handshakes = 0;
  int n_probes = 0;
  bit prev_rst = 1'b1;

  function automatic int lowest_valid(input logic [N_IN-1:0] valids);
    for (int src = 0; src < N_IN; src++) if (valids[src]) return src;
    return -1;
  endfunction

  // A delivered record must be the oldest outstanding record of exactly one
  // input; anything else is invented, duplicated or reordered.
  task automatic deliver(input logic [31:0] data, output bit good);
    int matched;
    matched = -1;
    for (int src = 0; src < N_IN; src++) begin
      if (taken_q[src].size() != 0 && taken_q[src][0] == data) begin
        if (matched >= 0) fail($sformatf("record %08h is outstanding at two inputs", data));
        else matched = src;
      end
    end
    if (matched < 0) begin
      fail($sformatf("m_data %08h is not the oldest outstanding record of any input", data));
    end else begin
      void'(taken_q[matched].pop_front());
      n_delivered[matched]++;
    end
    good = matched >= 0;
    delivered_log.push_back(data);
  endtask

  task automatic check_outputs();
    if (m_valid !== model_valid)
      fail($sformatf("m_valid = %0b, model expects %0b", m_valid, model_valid));
    else if (model_data_known && (model_valid || model_after_reset) && m_data !== model_data)
      fail($sformatf(
           "m_data = %08h, model expects %08h (%s)",
           m_data,
           model_data,
           model_valid ? $sformatf(
               "record of input %0d", model_src
           ) : "cleared by rst_sys"
           ));
  endtask

  task automatic check_readies(input bit slot_free);
    int winner;
    logic [N_IN-1:0] expected;
    winner   = lowest_valid(src_valid);
    expected = '0;
    if (slot_free && winner >= 0) expected[winner] = 1'b1;
    if (dut_ready !== expected)
      fail($sformatf(
           "s_ready = %b, model expects %b (s_valid %b, m_valid %0b, m_ready %0b)",
           dut_ready,
           expected,
           src_valid,
           m_valid,
           sink_ready
           ));
  endtask

  // Source update for one input after this edge's handshake.
  task automatic produce(input int src, input bit handed_over);
    bit offer_now;
    if (src_valid[src] && !handed_over) return;  // holds its record
    if (directed_mode) offer_now = offer_q[src].size() != 0;
    else if (handed_over) offer_now = $urandom_range(99) < b2b_pct[src];
    else offer_now = $urandom_range(99) < start_pct[src];
    if (offer_now) begin
      src_valid[src] <= 1'b1;
      src_data[src]  <= directed_mode ? offer_q[src].pop_front() : make_record(src);
    end else begin
      // Idle data lines churn: nothing on them may reach m_data.
      src_valid[src] <= 1'b0;
      src_data[src]  <= $urandom;
    end
  endtask

  task automatic drive_sink();
    case (sink_mode)
      SINK_ALWAYS: sink_ready <= 1'b1;
      SINK_RANDOM: sink_ready <= ($urandom_range(99) < sink_pct);
      SINK_STRETCHES: begin
        if (stretch_left == 0) begin
          stretch_low = !stretch_low;
          stretch_left = stretch_low ? $urandom_range(STALL_STRETCH_MAX, STALL_STRETCH_MIN) :
              $urandom_range(READY_BURST_MAX, 1);
        end
        stretch_left--;
        sink_ready <= !stretch_low;
      end
      default: sink_ready <= directed_ready;
    endcase
  endtask

  always @(posedge clk_sys) begin : cycle_model
    bit slot_free;
    bit handed_over;
    bit good;
    int winner;
    int outstanding;
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      $fatal(1, "FAIL %s watchdog: %0d clk_sys cycles without finishing", NAME, cycles);
    // The outputs seen at this edge come from the previous edge.
    if (model_known) begin
      check_outputs();
      slot_free = !model_valid || sink_ready;
      // The ready rule holds in every cycle, rst_sys or not.
      check_readies(slot_free);
    end
    if (rst_sys) begin
      if (model_known && !prev_rst) begin
        n_resets++;
        if (model_valid || src_valid != '0) n_resets_busy++;
      end
      // A record the sink takes at this edge is delivered; the rest of the
      // path is cleared, and a handshake at this edge is void.
      if (model_known && m_valid && sink_ready) deliver(m_data, good);
      if ((src_valid & dut_ready) != '0) n_void_handshakes++;
      for (int src = 0; src < N_IN; src++) begin
        taken_q[src].delete();
        src_valid[src] <= 1'b0;
        src_data[src]  <= $urandom;
      end
      model_known = 1;
      model_valid = 0;
      model_data = '0;
      model_data_known = 1;
      model_after_reset = 1;
    end else if (model_known) begin
      if ((src_valid & (src_valid - 1'b1)) != '0 && slot_free) n_conflicts++;
      if (src_valid == '1 && slot_free) n_all_valid++;
      if (m_valid && !sink_ready && src_valid != '0) n_stall_waiting++;
      if (m_valid && sink_ready) begin
        deliver(m_data, good);
        if (rate_active && good) rate_records++;
        if (src_valid != '0) n_take_and_deliver++;
      end
      if (rate_active) rate_cycles++;
      for (int src = 0; src < N_IN; src++) begin
        handed_over = src_valid[src] && dut_ready[src];
        if (handed_over) begin
          taken_q[src].push_back(src_data[src]);
          n_taken[src]++;
        end
        produce(src, handed_over);
      end
      outstanding = 0;
      for (int src = 0; src < N_IN; src++) outstanding += taken_q[src].size();
      if (outstanding > 1)
        fail($sformatf("%0d records taken but not delivered: the register holds one", outstanding));
      if (slot_free) begin
        winner = lowest_valid(src_valid);
        model_valid = winner >= 0;
        model_data_known = winner >= 0;
        model_after_reset = 0;
        if (winner >= 0) begin
          model_data = src_data[winner];
          model_src  = winner;
        end
      end
    end
    prev_rst = rst_sys;
    drive_sink();
  end

  // m_valid and m_data are flop outputs: inputs perturbed between edges must
  // not move them. s_ready may move (it is combinational).
  initial begin : probe
    logic held_valid;
    logic [31:0] held_data;
    forever begin
      @(posedge clk_sys);
      #(PROBE_AT);
      held_valid  = m_valid;
      held_data   = m_data;
      probe_valid = N_IN'($urandom);
      for (int src = 0; src < N_IN; src++) probe_data[32*src+:32] = $urandom;
      probe_ready  = $urandom_range(1);
      probe_active = 1'b1;
      #(PROBE_HOLD);
      if (m_valid !== held_valid || m_data !== held_data)
        fail($sformatf(
             "m_valid/m_data moved from %0b/%08h to %0b/%08h between edges with the inputs",
             held_valid,
             held_data,
             m_valid,
             m_data
             ));
      probe_active = 1'b0;
      n_probes++;
    end
  end

  // ------------------------------------------------------------------ directed helpers
  task automatic cycles_wait(input int count);
    repeat (count) @(negedge clk_sys);
  endtask

  task automatic pulse_rst_sys(input int count);
    @(negedge clk_sys);
    rst_sys = 1'b1;
    cycles_wait(count);
    rst_sys = 1'b0;
  endtask

  function automatic bit offers_left();
    for (int src = 0; src < N_IN; src++) if (offer_q[src].size() != 0) return 1;
    return 0;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (guard < DRAIN_CYCLES_MAX && (src_valid != '0 || m_valid || offers_left())) begin
      @(negedge clk_sys);
      guard++;
    end
    if (guard >= DRAIN_CYCLES_MAX) fail("arbiter did not drain");
    cycles_wait(2);
  endtask

  task automatic expect_log(input string what, input logic [31:0] expected[$]);
    if (delivered_log.size() != expected.size()) begin
      fail($sformatf(
           "%s: %0d records delivered, expected %0d", what, delivered_log.size(), expected.size()));
      return;
    end
    foreach (expected[idx])
      if (delivered_log[idx] !== expected[idx])
        fail($sformatf(
             "%s: record %0d is %08h, expected %08h", what, idx, delivered_log[idx], expected[idx]
             ));
  endtask

  function automatic logic [31:0] rec_id(input int src, input int idx);
    return 32'h0100_0000 * (src + 1) + 32'(idx);
  endfunction

  task automatic directed_cases();
    logic [31:0] expected[$];

    // Nothing offered: m_valid stays low whatever the sink does.
    directed_ready = 1'b1;
    cycles_wait(10);
    directed_ready = 1'b0;
    cycles_wait(10);
    if (m_valid) fail("m_valid with no record offered");
    if (delivered_log.size() != 0) fail("records delivered with none offered");

    // One record from each input alone, sink ready.
    delivered_log.delete();
    expected.delete();
    directed_ready = 1'b1;
    for (int src = 0; src < N_IN; src++) begin
      offer_q[src].push_back(rec_id(src, 0));
      expected.push_back(rec_id(src, 0));
      wait_idle();
    end
    expect_log("one record per input", expected);

    // Every input offers at once into an empty register with the sink
    // stalled: input 0 is taken and nothing more until the sink takes it;
    // then inputs in index order.
    delivered_log.delete();
    expected.delete();
    directed_ready = 1'b0;
    for (int src = 0; src < N_IN; src++) begin
      offer_q[src].push_back(rec_id(src, 16));
      expected.push_back(rec_id(src, 16));
    end
    cycles_wait(30);
    if (!m_valid || m_data !== rec_id(0, 16))
      fail($sformatf("stalled output holds %0b/%08h, expected input 0's record", m_valid, m_data));
    if (dut_ready != '0) fail($sformatf("s_ready %b while the sink is stalled", dut_ready));
    directed_ready = 1'b1;
    wait_idle();
    expect_log("simultaneous offer", expected);

    // Every pair of inputs offering at once: the lower index first.
    for (int low = 0; low < N_IN; low++) begin
      for (int high = low + 1; high < N_IN; high++) begin
        delivered_log.delete();
        directed_ready = 1'b0;
        offer_q[high].push_back(rec_id(high, 32 + low));
        offer_q[low].push_back(rec_id(low, 32 + high));
        cycles_wait(4);
        directed_ready = 1'b1;
        wait_idle();
        expect_log($sformatf("pair %0d/%0d", low, high),
                   '{rec_id(low, 32 + high), rec_id(high, 32 + low)});
      end
    end

    // Backlogs of three records at every input, back to back, sink ready:
    // input 0's backlog first, one record a cycle.
    delivered_log.delete();
    expected.delete();
    for (int src = 0; src < N_IN; src++) begin
      for (int idx = 0; idx < 3; idx++) begin
        offer_q[src].push_back(rec_id(src, 64 + idx));
        expected.push_back(rec_id(src, 64 + idx));
      end
    end
    directed_ready = 1'b1;
    wait_idle();
    expect_log("back-to-back backlog", expected);

    // A higher-priority record arriving while a lower one waits behind a
    // stalled sink overtakes the lower input's second record, never the one
    // already in the register.
    if (N_IN > 1) begin
      delivered_log.delete();
      directed_ready = 1'b0;
      offer_q[N_IN-1].push_back(rec_id(N_IN - 1, 80));
      offer_q[N_IN-1].push_back(rec_id(N_IN - 1, 81));
      cycles_wait(5);
      offer_q[0].push_back(rec_id(0, 80));
      cycles_wait(5);
      if (!m_valid || m_data !== rec_id(N_IN - 1, 80))
        fail("late higher priority: the held record changed while the sink was stalled");
      directed_ready = 1'b1;
      wait_idle();
      expect_log("late higher priority",
                 '{rec_id(N_IN - 1, 80), rec_id(0, 80), rec_id(N_IN - 1, 81)});
    end

    // Data patterns through each input, the sink alternating.
    delivered_log.delete();
    expected.delete();
    for (int src = 0; src < N_IN; src++) begin
      offer_q[src].push_back(32'h0000_0000);
      offer_q[src].push_back(32'hFFFF_FFFF);
      offer_q[src].push_back(32'hAAAA_AAAA);
      offer_q[src].push_back(32'h5555_5555);
      expected.push_back(32'h0000_0000);
      expected.push_back(32'hFFFF_FFFF);
      expected.push_back(32'hAAAA_AAAA);
      expected.push_back(32'h5555_5555);
      for (int idx = 0; idx < 40; idx++) begin
        directed_ready = idx[1];
        @(negedge clk_sys);
      end
      directed_ready = 1'b1;
      wait_idle();
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      offer_q[bit_index%N_IN].push_back(32'h1 << bit_index);
      expected.push_back(32'h1 << bit_index);
      wait_idle();
    end
    expect_log("data patterns", expected);

    // rst_sys with a stalled record and backlogs at every input: nothing
    // from before the reset is delivered, m_data reads 0, traffic resumes.
    delivered_log.delete();
    directed_ready = 1'b0;
    for (int src = 0; src < N_IN; src++) offer_q[src].push_back(32'hEE00_0000 + 32'(src));
    cycles_wait(6);
    if (!m_valid) fail("reset case: no stalled record before rst_sys");
    for (int src = 0; src < N_IN; src++) offer_q[src].delete();
    pulse_rst_sys(1);
    if (m_valid) fail("m_valid after rst_sys");
    if (m_data !== '0) fail($sformatf("m_data = %08h after rst_sys, expected 0", m_data));
    directed_ready = 1'b1;
    cycles_wait(5);
    if (delivered_log.size() != 0)
      fail($sformatf("%0d records from before rst_sys delivered", delivered_log.size()));
    offer_q[N_IN-1].push_back(32'hB300_0000);
    offer_q[0].push_back(32'hC300_0000);
    wait_idle();
    expect_log("after rst_sys", (N_IN > 1) ? '{32'hC300_0000, 32'hB300_0000} :
               '{32'hB300_0000, 32'hC300_0000});

    // A long stall with every input waiting: nothing moves.
    delivered_log.delete();
    expected.delete();
    directed_ready = 1'b0;
    for (int src = 0; src < N_IN; src++) begin
      offer_q[src].push_back(rec_id(src, 96));
      offer_q[src].push_back(rec_id(src, 97));
      expected.push_back(rec_id(src, 96));
      expected.push_back(rec_id(src, 97));
    end
    cycles_wait(STALL_STRETCH_MAX);
    if (delivered_log.size() != 0) fail("records delivered while m_ready was low");
    directed_ready = 1'b1;
    wait_idle();
    expect_log("long stall", expected);
  endtask

  function automatic int pick_pct();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 100;
      2: return 3;
      default: return $urandom_range(100);
    endcase
  endfunction

  task automatic random_segment(input int index);
    int length;
    int reset_at;
    int quiet_below;
    // A third of the segments keep the inputs below a random index idle, so
    // that the low-priority inputs are served often too.
    quiet_below = ($urandom_range(2) == 0) ? $urandom_range(N_IN - 1) : 0;
    for (int src = 0; src < N_IN; src++) begin
      start_pct[src] = (src < quiet_below) ? 0 : pick_pct();
      b2b_pct[src]   = (src < quiet_below) ? 0 : pick_pct();
    end
    case ($urandom_range(
        3
    ))
      0: sink_mode = SINK_ALWAYS;
      1: sink_mode = SINK_STRETCHES;
      default: sink_mode = SINK_RANDOM;
    endcase
    sink_pct = pick_pct();
    length   = $urandom_range(SEGMENT_CYCLES_MAX, SEGMENT_CYCLES_MIN);
    reset_at = (index < 4 || $urandom_range(2) == 0) ? $urandom_range(length - 1) : -1;
    $display("%s segment %0d: sink mode %0d (%0d%%) %0d cycles%s", NAME, index, sink_mode,
             sink_pct, length, reset_at >= 0 ? " with rst_sys" : "");
    for (int cycle = 0; cycle < length; cycle++) begin
      @(negedge clk_sys);
      if (cycle == reset_at) pulse_rst_sys($urandom_range(RST_MAX_CYCLES, RST_MIN_CYCLES));
    end
  endtask

  task automatic measure_rate();
    real rate;
    for (int src = 0; src < N_IN; src++) begin
      start_pct[src] = 100;
      b2b_pct[src]   = 100;
    end
    sink_mode = SINK_ALWAYS;
    cycles_wait(FILL_CYCLES);
    rate_active = 1;
    cycles_wait(RATE_WINDOW);
    rate_active = 0;
    rate = (rate_cycles > 0) ? real'(rate_records) / real'(rate_cycles) : 0.0;
    $display("FIGURE vox_evt_arb_records_per_cycle %s value=%0.4f target=1", NAME, rate);
    if (rate_cycles != RATE_WINDOW)
      fail($sformatf("rate window counted %0d edges, expected %0d", rate_cycles, RATE_WINDOW));
    if (rate < RATE_TARGET)
      fail($sformatf(
           "%0d records in %0d cycles with every input full and the sink ready",
           rate_records,
           rate_cycles
           ));
  endtask

  initial begin
    int total_delivered;
    errors = 0;
    done   = 0;
    for (int src = 0; src < N_IN; src++) begin
      src_data[src] = $urandom;
      next_seq[src] = 0;
      start_pct[src] = 0;
      b2b_pct[src] = 0;
      n_taken[src] = 0;
      n_delivered[src] = 0;
    end
    // Power-up reset from a random register state.
    cycles_wait($urandom_range(6, 2));
    rst_sys = 1'b0;
    cycles_wait(2);
    directed_cases();

    directed_mode = 0;
    for (int index = 0; index < NUM_SEGMENTS; index++) random_segment(index);
    measure_rate();

    for (int src = 0; src < N_IN; src++) start_pct[src] = 0;
    for (int src = 0; src < N_IN; src++) b2b_pct[src] = 0;
    sink_mode = SINK_ALWAYS;
    wait_idle();
    for (int src = 0; src < N_IN; src++)
    if (taken_q[src].size() != 0)
      fail($sformatf("%0d records of input %0d taken and never delivered", taken_q[src].size(), src
           ));

    total_delivered = 0;
    for (int src = 0; src < N_IN; src++) begin
      $display("COVER %s input %0d: taken=%0d delivered=%0d", NAME, src, n_taken[src],
               n_delivered[src]);
      total_delivered += n_delivered[src];
      if (n_delivered[src] < 200) fail($sformatf("input %0d delivered too few records", src));
    end
    $display("COVER %s conflicts=%0d all_valid=%0d stall_waiting=%0d take_and_deliver=%0d", NAME,
             n_conflicts, n_all_valid, n_stall_waiting, n_take_and_deliver);
    $display("COVER %s resets=%0d busy=%0d void_handshakes=%0d probes=%0d", NAME, n_resets,
             n_resets_busy, n_void_handshakes, n_probes);
    if ((N_IN > 1 && (n_conflicts < 100 || n_all_valid < 100)) || n_stall_waiting < 1000 ||
        n_take_and_deliver < 1000 || n_resets < 10 || n_resets_busy < 5 || n_void_handshakes < 1)
      fail("stimulus did not reach every situation often enough");
    done = 1;
  end

endmodule

// One wrapper per parameter set; each is a unit top.

module tb_vox_evt_arb;
  int seed = 0;
  bit done;
  int errors;

  tb_vox_evt_arb_core #(
      .N_IN(3),
      .NAME("N_IN=3")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_vox_evt_arb N_IN=3 seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_vox_evt_arb N_IN=3 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_vox_evt_arb N_IN=3 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule

module tb_vox_evt_arb_n1;
  int seed = 0;
  bit done;
  int errors;

  tb_vox_evt_arb_core #(
      .N_IN(1),
      .NAME("N_IN=1")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_vox_evt_arb_n1 N_IN=1 seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_vox_evt_arb_n1 N_IN=1 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_vox_evt_arb_n1 N_IN=1 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule

module tb_vox_evt_arb_n8;
  int seed = 0;
  bit done;
  int errors;

  tb_vox_evt_arb_core #(
      .N_IN(8),
      .NAME("N_IN=8")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_vox_evt_arb_n8 N_IN=8 seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_vox_evt_arb_n8 N_IN=8 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_vox_evt_arb_n8 N_IN=8 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule

module tb_vox_evt_arb_n2;
  int seed = 0;
  bit done;
  int errors;

  tb_vox_evt_arb_core #(
      .N_IN(2),
      .NAME("N_IN=2")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_vox_evt_arb_n2 N_IN=2 seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_vox_evt_arb_n2 N_IN=2 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_vox_evt_arb_n2 N_IN=2 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule
