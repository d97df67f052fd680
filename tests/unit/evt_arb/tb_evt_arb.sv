// Unit test of the common vox_evt_arb in vox_scan's port mapping (N_IN 3:
// guard, FIFO, config) against the specification's Events (m_evt) section: a
// cycle model of the fixed-priority output register, a scoreboard for loss,
// duplication and per-source order, directed and random traffic with rst_sys
// in operation, and the one-record-a-cycle figure.

module tb_evt_arb;

  localparam int NUM_SOURCES = 3;
  // Source indices in priority order: a lower index wins.
  localparam int SRC_GUARD = 0;
  localparam int SRC_FIFO = 1;
  localparam int SRC_CFG = 2;
  localparam int CLK_HALF = 5;
  // Integration requirements: rst_sys is held for at least 4 cycles.
  localparam int RST_MIN_CYCLES = 4;
  localparam int RST_MAX_CYCLES = 12;
  localparam int NUM_SEGMENTS = 80;
  localparam int SEGMENT_CYCLES_MIN = 300;
  localparam int SEGMENT_CYCLES_MAX = 3000;
  // Sink stretches for the mostly-stalled pattern.
  localparam int STALL_STRETCH_MIN = 100;
  localparam int STALL_STRETCH_MAX = 600;
  localparam int READY_BURST_MAX = 12;
  // Throughput figure: every source always has a record, the sink is always
  // ready; measured over RATE_WINDOW edges after FILL_CYCLES edges.
  localparam int FILL_CYCLES = 16;
  localparam int RATE_WINDOW = 20000;
  localparam real RATE_TARGET = 1.0;
  localparam int DRAIN_CYCLES_MAX = 1000;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int MAX_FAIL_LINES = 40;

  localparam int SINK_ALWAYS = 0;
  localparam int SINK_STRETCHES = 1;
  localparam int SINK_RANDOM = 2;
  localparam int SINK_DIRECTED = 3;

  // ------------------------------------------------------------------ DUT
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;  // asserted at power-up, as the integration rules require
  logic [NUM_SOURCES-1:0] src_valid = '0;
  logic [31:0] src_data[NUM_SOURCES];
  logic sink_ready = 1'b0;
  wire [NUM_SOURCES-1:0] dut_ready;
  wire m_evt_valid;
  wire [31:0] m_evt_data;

  vox_evt_arb #(
      .N_IN(NUM_SOURCES)
  ) u_dut (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid(src_valid),
      .s_ready(dut_ready),
      .s_data ({src_data[SRC_CFG], src_data[SRC_FIFO], src_data[SRC_GUARD]}),
      .m_valid(m_evt_valid),
      .m_ready(sink_ready),
      .m_data (m_evt_data)
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  // ------------------------------------------------------------------ bookkeeping
  int errors = 0;
  int seed = 0;
  int cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t cycle=%0d %s", $time, cycles, msg);
  endtask

  function automatic string src_name(input int src);
    case (src)
      SRC_GUARD: return "guard";
      SRC_FIFO:  return "FIFO";
      default:   return "config";
    endcase
  endfunction

  // Random records are a bijection of (source, sequence number), so every
  // record of a run is distinct and every bit of the data path toggles.
  int unsigned next_seq[NUM_SOURCES];

  function automatic logic [31:0] make_record(input int src);
    logic [31:0] mix;
    mix = {src[1:0], next_seq[src][29:0]};
    next_seq[src]++;
    mix = mix ^ (mix >> 16);
    mix = mix * 32'h045d_9f3b;
    mix = mix ^ (mix >> 16);
    return mix;
  endfunction

  // ------------------------------------------------------------------ stimulus controls
  // Random producers: an idle source offers a record with start_pct per
  // cycle; after a handshake it offers the next one at once with b2b_pct.
  // Directed producers offer the contents of offer_q back to back.
  bit directed_mode = 1;
  int start_pct[NUM_SOURCES];
  int b2b_pct[NUM_SOURCES];
  logic [31:0] offer_q[NUM_SOURCES][$];
  bit withdraw_req[NUM_SOURCES];
  int sink_mode = SINK_DIRECTED;
  int sink_pct = 50;
  logic directed_ready = 1'b0;
  int stretch_left = 0;
  bit stretch_low = 0;

  // ------------------------------------------------------------------ model and scoreboard
  // Cycle model (Events (m_evt)): a registered output that holds while
  // m_evt_ready is low and, when empty or emptied in this cycle, takes the
  // highest-priority offered record (guard > FIFO > config).
  bit model_known = 0;
  bit model_valid = 0;
  logic [31:0] model_data = '0;
  int model_src = 0;
  // Scoreboard: records handed over by each source and not yet seen on
  // m_evt, in the order handed over.
  logic [31:0] taken_q[NUM_SOURCES][$];
  logic [31:0] delivered_log[$];
  bit prev_stall = 0;
  bit prev_rst = 1'b1;
  logic [31:0] prev_data = '0;
  bit rate_active = 0;
  int rate_cycles = 0;
  int rate_records = 0;

  int n_taken[NUM_SOURCES];
  int n_delivered[NUM_SOURCES];
  int n_delivered_random[NUM_SOURCES];
  int n_conflict_gf = 0;
  int n_conflict_gc = 0;
  int n_conflict_fc = 0;
  int n_conflict_all = 0;
  int n_stall_waiting = 0;
  int n_long_stalls = 0;
  int stall_run = 0;
  int n_take_and_deliver = 0;
  int n_resets = 0;
  int n_resets_busy = 0;
  int n_discarded = 0;
  int n_withdrawn = 0;
  int n_reset_deliveries = 0;

  function automatic int highest_valid(input logic [NUM_SOURCES-1:0] valids);
    for (int src = 0; src < NUM_SOURCES; src++) if (valids[src]) return src;
    return -1;
  endfunction

  // A record seen on m_evt must be the oldest outstanding record of one
  // source; anything else is invented, duplicated, reordered or follows a
  // lost one.
  task automatic deliver(input logic [31:0] data, output bit good);
    int matched;
    matched = -1;
    for (int src = 0; src < NUM_SOURCES; src++) begin
      if (taken_q[src].size() != 0 && taken_q[src][0] == data) begin
        if (matched >= 0) fail($sformatf("record %08h is outstanding at two sources", data));
        else matched = src;
      end
    end
    if (matched < 0) begin
      fail($sformatf("m_evt record %08h is not the oldest outstanding record of any source", data));
    end else begin
      void'(taken_q[matched].pop_front());
      n_delivered[matched]++;
    end
    good = matched >= 0;
    delivered_log.push_back(data);
  endtask

  task automatic check_outputs();
    if (m_evt_valid !== model_valid)
      fail($sformatf("m_evt_valid = %0b, model expects %0b", m_evt_valid, model_valid));
    else if (model_valid && m_evt_data !== model_data)
      fail($sformatf(
           "m_evt_data = %08h, model expects %08h (%s record)",
           m_evt_data,
           model_data,
           src_name(
               model_src
           )
           ));
    // Held while stalled, checked apart from the model.
    if (prev_stall) begin
      if (!m_evt_valid) fail("m_evt_valid dropped while m_evt_ready was low");
      else if (m_evt_data !== prev_data)
        fail($sformatf("m_evt_data changed from %08h to %08h while stalled", prev_data, m_evt_data
             ));
    end
  endtask

  task automatic check_readies(input bit slot_free);
    int winner;
    logic [NUM_SOURCES-1:0] expected;
    winner   = highest_valid(src_valid);
    expected = '0;
    if (slot_free && winner >= 0) expected[winner] = 1'b1;
    for (int src = 0; src < NUM_SOURCES; src++) begin
      // A ready without a valid does not take anything; only the handshake
      // is specified.
      if (src_valid[src] && dut_ready[src] !== expected[src])
        fail($sformatf(
             "%s ready = %0b, model expects %0b (valids %03b, m_evt_valid %0b, m_evt_ready %0b)",
             src_name(
                 src
             ),
             dut_ready[src],
             expected[src],
             src_valid,
             m_evt_valid,
             sink_ready
             ));
    end
  endtask

  task automatic count_conflicts(input bit slot_free);
    if (!slot_free) return;
    if (src_valid == 3'b111) n_conflict_all++;
    else if (src_valid == 3'b011) n_conflict_gf++;
    else if (src_valid == 3'b101) n_conflict_gc++;
    else if (src_valid == 3'b110) n_conflict_fc++;
  endtask

  // Producer update for one source after this edge's handshake.
  task automatic produce(input int src, input bit handed_over);
    bit offer_now;
    if (src_valid[src] && !handed_over && !withdraw_req[src]) return;  // holds its record
    if (src_valid[src] && !handed_over && withdraw_req[src]) n_withdrawn++;
    withdraw_req[src] = 0;
    if (directed_mode) offer_now = offer_q[src].size() != 0;
    else if (handed_over) offer_now = $urandom_range(99) < b2b_pct[src];
    else offer_now = $urandom_range(99) < start_pct[src];
    if (offer_now) begin
      src_valid[src] <= 1'b1;
      src_data[src]  <= directed_mode ? offer_q[src].pop_front() : make_record(src);
    end else begin
      // Idle data lines churn: nothing on them may reach m_evt.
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
      $fatal(1, "FAIL watchdog: %0d clk_sys cycles without finishing", cycles);
    // The outputs seen at this edge come from the previous edge.
    if (model_known) check_outputs();
    if (rst_sys) begin
      // rst_sys clears the whole event path: the output register and every
      // source's pending record.
      if (model_known && !prev_rst) begin
        n_resets++;
        if (model_valid || src_valid != '0) n_resets_busy++;
      end
      // A record on m_evt that the sink takes at this edge has been
      // delivered; what the sink does not take is discarded.
      if (model_known && m_evt_valid && sink_ready) begin
        deliver(m_evt_data, good);
        n_reset_deliveries++;
      end
      for (int src = 0; src < NUM_SOURCES; src++) begin
        n_discarded += taken_q[src].size();
        taken_q[src].delete();
        withdraw_req[src] = 0;
        src_valid[src] <= 1'b0;
        src_data[src]  <= $urandom;
      end
      model_known = 1;
      model_valid = 0;
      prev_stall  = 0;
      stall_run   = 0;
    end else if (model_known) begin
      slot_free = !model_valid || sink_ready;
      check_readies(slot_free);
      count_conflicts(slot_free);
      if (m_evt_valid && !sink_ready) begin
        if (src_valid != '0) n_stall_waiting++;
        stall_run++;
        if (stall_run == STALL_STRETCH_MIN) n_long_stalls++;
      end else begin
        stall_run = 0;
      end
      if (m_evt_valid && sink_ready) begin
        deliver(m_evt_data, good);
        // The figure counts only records the scoreboard accepts.
        if (rate_active && good) rate_records++;
        if (src_valid != '0) n_take_and_deliver++;
      end
      if (rate_active) rate_cycles++;
      for (int src = 0; src < NUM_SOURCES; src++) begin
        handed_over = src_valid[src] && dut_ready[src];
        if (handed_over) begin
          taken_q[src].push_back(src_data[src]);
          n_taken[src]++;
        end
        produce(src, handed_over);
      end
      outstanding = taken_q[SRC_GUARD].size() + taken_q[SRC_FIFO].size() + taken_q[SRC_CFG].size();
      if (outstanding > 1)
        fail($sformatf(
             "%0d records taken but not on m_evt: the output register holds one", outstanding));
      if (slot_free) begin
        winner = highest_valid(src_valid);
        model_valid = winner >= 0;
        if (winner >= 0) begin
          model_data = src_data[winner];
          model_src  = winner;
        end
      end
      prev_stall = m_evt_valid && !sink_ready;
      prev_data  = m_evt_data;
    end
    prev_rst = rst_sys;
    drive_sink();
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

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (guard < DRAIN_CYCLES_MAX &&
           (src_valid != '0 || m_evt_valid || offer_q[SRC_GUARD].size() != 0 ||
            offer_q[SRC_FIFO].size() != 0 || offer_q[SRC_CFG].size() != 0)) begin
      @(negedge clk_sys);
      guard++;
    end
    if (guard >= DRAIN_CYCLES_MAX) fail("event path did not drain");
    cycles_wait(2);
  endtask

  // Compare the records seen on m_evt since the log was cleared with the
  // order the specification gives.
  task automatic expect_log(input string what, input logic [31:0] expected[$]);
    if (delivered_log.size() != expected.size()) begin
      fail($sformatf(
           "%s: %0d records on m_evt, expected %0d", what, delivered_log.size(), expected.size()));
      return;
    end
    foreach (expected[idx])
      if (delivered_log[idx] !== expected[idx])
        fail($sformatf(
             "%s: record %0d on m_evt is %08h, expected %08h",
             what,
             idx,
             delivered_log[idx],
             expected[idx]
             ));
  endtask

  task automatic directed_cases();
    logic [31:0] expected[$];
    logic [31:0] patterns[$];

    // Nothing offered: m_evt stays empty whatever the sink does.
    directed_ready = 1'b1;
    cycles_wait(10);
    directed_ready = 1'b0;
    cycles_wait(10);
    if (m_evt_valid) fail("m_evt_valid with no record offered");
    if (delivered_log.size() != 0) fail("records on m_evt with none offered");

    // One record from each source alone, sink ready.
    delivered_log.delete();
    directed_ready = 1'b1;
    for (int src = 0; src < NUM_SOURCES; src++) begin
      offer_q[src].push_back(32'h1000_0000 * (src + 1) + 32'h0000_0001);
      wait_idle();
    end
    expect_log("one record per source", '{32'h1000_0001, 32'h2000_0001, 32'h3000_0001});

    // All three offer together into an empty register with the sink
    // stalled: the guard record is taken first and nothing more until the
    // sink takes it; then FIFO, then config.
    delivered_log.delete();
    directed_ready = 1'b0;
    offer_q[SRC_GUARD].push_back(32'hA000_0000);
    offer_q[SRC_FIFO].push_back(32'hB000_0000);
    offer_q[SRC_CFG].push_back(32'hC000_0000);
    cycles_wait(30);
    if (!m_evt_valid || m_evt_data !== 32'hA000_0000)
      fail($sformatf(
           "stalled m_evt holds %0b/%08h, expected the guard record A0000000",
           m_evt_valid,
           m_evt_data
           ));
    if (src_valid != 3'b110) fail($sformatf("valids %03b while stalled, expected 110", src_valid));
    directed_ready = 1'b1;
    wait_idle();
    expect_log("simultaneous offer", '{32'hA000_0000, 32'hB000_0000, 32'hC000_0000});

    // Backlogs of three records at each source, offered back to back.
    delivered_log.delete();
    expected.delete();
    for (int src = 0; src < NUM_SOURCES; src++) begin
      for (int idx = 0; idx < 3; idx++) begin
        offer_q[src].push_back(32'h0100_0000 * (src + 1) + 32'(idx));
        expected.push_back(32'h0100_0000 * (src + 1) + 32'(idx));
      end
    end
    directed_ready = 1'b1;
    wait_idle();
    expect_log("back-to-back backlog", expected);

    // A guard record arriving while config waits behind a stalled sink
    // overtakes it; a FIFO record arriving next goes between them.
    delivered_log.delete();
    directed_ready = 1'b0;
    offer_q[SRC_CFG].push_back(32'hC100_0000);
    offer_q[SRC_CFG].push_back(32'hC100_0001);
    cycles_wait(5);
    offer_q[SRC_GUARD].push_back(32'hA100_0000);
    cycles_wait(5);
    offer_q[SRC_FIFO].push_back(32'hB100_0000);
    cycles_wait(5);
    directed_ready = 1'b1;
    wait_idle();
    expect_log("late higher priority",
               '{32'hC100_0000, 32'hA100_0000, 32'hB100_0000, 32'hC100_0001});

    // Data patterns through each source, with the sink alternating.
    delivered_log.delete();
    expected.delete();
    patterns = '{32'h0000_0000, 32'hFFFF_FFFF, 32'hAAAA_AAAA, 32'h5555_5555, 32'h8000_0001};
    for (int src = 0; src < NUM_SOURCES; src++) begin
      foreach (patterns[idx]) begin
        offer_q[src].push_back(patterns[idx]);
        expected.push_back(patterns[idx]);
      end
      for (int idx = 0; idx < 40; idx++) begin
        directed_ready = idx[1];
        @(negedge clk_sys);
      end
      directed_ready = 1'b1;
      wait_idle();
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      offer_q[bit_index%NUM_SOURCES].push_back(32'h1 << bit_index);
      expected.push_back(32'h1 << bit_index);
      wait_idle();
    end
    expect_log("data patterns", expected);

    // Bad input: a FIFO record withdrawn before it was taken never reaches
    // m_evt. The withdrawal breaks the rule that the bound checker asserts,
    // so assertions are off for the one edge that sees it (Verilator applies
    // $assertoff to every assertion, not only the one named).
    delivered_log.delete();
    directed_ready = 1'b0;
    offer_q[SRC_CFG].push_back(32'hC200_0000);
    cycles_wait(3);
    offer_q[SRC_FIFO].push_back(32'hDEAD_0000);
    cycles_wait(4);
    if (src_valid[SRC_FIFO] !== 1'b1 || src_data[SRC_FIFO] !== 32'hDEAD_0000)
      fail("withdraw case: FIFO record not offered");
    withdraw_req[SRC_FIFO] = 1;
    @(negedge clk_sys);
    $assertoff(0, tb_evt_arb.u_dut.u_evt_arb_chk.g_input[SRC_FIFO].a_s_valid_held);
    @(negedge clk_sys);
    $asserton(0, tb_evt_arb.u_dut.u_evt_arb_chk.g_input[SRC_FIFO].a_s_valid_held);
    offer_q[SRC_FIFO].push_back(32'hB200_0000);
    cycles_wait(4);
    directed_ready = 1'b1;
    wait_idle();
    expect_log("withdrawn record", '{32'hC200_0000, 32'hB200_0000});

    // rst_sys with a stalled record and backlogs at every source: nothing
    // from before the reset reaches m_evt, and traffic resumes after it.
    delivered_log.delete();
    directed_ready = 1'b0;
    for (int src = 0; src < NUM_SOURCES; src++) offer_q[src].push_back(32'hEE00_0000 + 32'(src));
    cycles_wait(6);
    if (!m_evt_valid) fail("reset case: no stalled record before rst_sys");
    for (int src = 0; src < NUM_SOURCES; src++) offer_q[src].delete();
    pulse_rst_sys(RST_MIN_CYCLES);
    if (m_evt_valid) fail("m_evt_valid after rst_sys");
    directed_ready = 1'b1;
    cycles_wait(5);
    if (delivered_log.size() != 0)
      fail($sformatf("%0d records from before rst_sys reached m_evt", delivered_log.size()));
    offer_q[SRC_FIFO].push_back(32'hB300_0000);
    offer_q[SRC_CFG].push_back(32'hC300_0000);
    wait_idle();
    expect_log("after rst_sys", '{32'hB300_0000, 32'hC300_0000});

    // A long stall with every source waiting: nothing moves.
    delivered_log.delete();
    directed_ready = 1'b0;
    for (int src = 0; src < NUM_SOURCES; src++) begin
      offer_q[src].push_back(32'h0F00_0000 + 32'(src));
      offer_q[src].push_back(32'h0F10_0000 + 32'(src));
    end
    cycles_wait(STALL_STRETCH_MAX);
    if (delivered_log.size() != 0) fail("records left m_evt while m_evt_ready was low");
    directed_ready = 1'b1;
    wait_idle();
    expect_log("long stall",
               '{
                   32'h0F00_0000,
                   32'h0F10_0000,
                   32'h0F00_0001,
                   32'h0F10_0001,
                   32'h0F00_0002,
                   32'h0F10_0002
               });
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
    for (int src = 0; src < NUM_SOURCES; src++) begin
      start_pct[src] = pick_pct();
      b2b_pct[src]   = pick_pct();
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
    reset_at = ($urandom_range(2) == 0) ? $urandom_range(length - 1) : -1;
    $display(
        "segment %0d: start %0d/%0d/%0d%% b2b %0d/%0d/%0d%% sink mode %0d (%0d%%) %0d cycles%s",
        index, start_pct[0], start_pct[1], start_pct[2], b2b_pct[0], b2b_pct[1], b2b_pct[2],
        sink_mode, sink_pct, length, reset_at >= 0 ? " with rst_sys" : "");
    for (int cycle = 0; cycle < length; cycle++) begin
      @(negedge clk_sys);
      if (cycle == reset_at) pulse_rst_sys($urandom_range(RST_MAX_CYCLES, RST_MIN_CYCLES));
    end
  endtask

  task automatic measure_rate();
    real rate;
    for (int src = 0; src < NUM_SOURCES; src++) begin
      start_pct[src] = 100;
      b2b_pct[src]   = 100;
    end
    sink_mode = SINK_ALWAYS;
    cycles_wait(FILL_CYCLES);
    rate_active = 1;
    cycles_wait(RATE_WINDOW);
    rate_active = 0;
    rate = (rate_cycles > 0) ? real'(rate_records) / real'(rate_cycles) : 0.0;
    $display("FIGURE arb_records_per_cycle value=%0.4f target=1", rate);
    if (rate_cycles != RATE_WINDOW)
      fail($sformatf("rate window counted %0d edges, expected %0d", rate_cycles, RATE_WINDOW));
    if (rate < RATE_TARGET)
      fail($sformatf(
           "%0d records in %0d cycles with every source full and the sink ready",
           rate_records,
           rate_cycles
           ));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_evt_arb seed=%0d", seed);
    for (int src = 0; src < NUM_SOURCES; src++) begin
      src_data[src] = $urandom;
      next_seq[src] = 0;
      start_pct[src] = 0;
      b2b_pct[src] = 0;
      withdraw_req[src] = 0;
      n_taken[src] = 0;
      n_delivered[src] = 0;
    end
    // Power-up reset from a random register state.
    cycles_wait(RST_MIN_CYCLES + 2);
    rst_sys = 1'b0;
    cycles_wait(2);
    directed_cases();

    directed_mode = 0;
    for (int index = 0; index < NUM_SEGMENTS; index++) random_segment(index);
    // The rate window serves the guard alone; coverage is judged before it.
    for (int src = 0; src < NUM_SOURCES; src++) n_delivered_random[src] = n_delivered[src];
    measure_rate();

    // Drain: sources stop, the sink takes everything left.
    for (int src = 0; src < NUM_SOURCES; src++) start_pct[src] = 0;
    for (int src = 0; src < NUM_SOURCES; src++) b2b_pct[src] = 0;
    sink_mode = SINK_ALWAYS;
    wait_idle();
    for (int src = 0; src < NUM_SOURCES; src++)
    if (taken_q[src].size() != 0)
      fail($sformatf("%0d %s records taken and never on m_evt", taken_q[src].size(), src_name(src)
           ));

    $display("COVER taken=%0d/%0d/%0d delivered=%0d/%0d/%0d conflicts gf=%0d gc=%0d fc=%0d all=%0d",
             n_taken[0], n_taken[1], n_taken[2], n_delivered[0], n_delivered[1], n_delivered[2],
             n_conflict_gf, n_conflict_gc, n_conflict_fc, n_conflict_all);
    $display("COVER stall_waiting=%0d long_stalls=%0d take_and_deliver=%0d resets=%0d busy=%0d",
             n_stall_waiting, n_long_stalls, n_take_and_deliver, n_resets, n_resets_busy);
    $display("COVER discarded=%0d taken_at_reset=%0d withdrawn=%0d", n_discarded,
             n_reset_deliveries, n_withdrawn);
    if (n_delivered_random[SRC_GUARD] < 2000 || n_delivered_random[SRC_FIFO] < 2000 ||
        n_delivered_random[SRC_CFG] < 2000 ||
        n_conflict_gf < 100 || n_conflict_gc < 100 || n_conflict_fc < 100 || n_conflict_all < 100 ||
        n_stall_waiting < 1000 || n_long_stalls < 10 || n_take_and_deliver < 1000 ||
        n_resets < 10 || n_resets_busy < 5 || n_withdrawn != 1)
      fail("stimulus did not reach every situation often enough");
    if (errors == 0) begin
      $display("PASS tb_evt_arb seed=%0d cycles=%0d", seed, cycles);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_evt_arb seed=%0d: %0d errors", seed, errors);
    end
  end

endmodule
