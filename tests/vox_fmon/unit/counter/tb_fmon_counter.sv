// Unit test of vox_fmon_counter against doc/vox_fmon.rst, Measurement: the
// 2-bit Gray window index moves mid-cycle, so the synchronizers change at a
// known edge and each count word is exact; a model of the cycle counter, the
// snapshot slot (taken or dropped), the index field, complete (single step
// only) and latest_count.

module tb_fmon_counter;

  localparam int CLK_HALF = 5;
  localparam int COUNT_MAX = (1 << 20) - 1;
  localparam int RST_MIN = 4;
  localparam int NUM_BOUNDARIES = 3000;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_FAIL_LINES = 40;
  // A toggle change between edges e0 and e1 reaches the change detector at
  // e2 (two synchronizer flops): the pulse cycle is [e2, e3).
  localparam int SYNC_EDGES = 2;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic [1:0] window_index = 2'b00;
  logic m_count_ready = 1'b0;
  wire m_count_valid;
  wire [22:0] m_count_data;
  wire [19:0] latest_count;
  wire latest_complete;

  vox_fmon_counter u_dut (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .window_index   (window_index),
      .m_count_valid  (m_count_valid),
      .m_count_ready  (m_count_ready),
      .m_count_data   (m_count_data),
      .latest_count   (latest_count),
      .latest_complete(latest_complete)
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  int errors = 0;
  int seed = 1;
  longint cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t cycle=%0d %s", $time, cycles, msg);
  endtask

  always @(posedge clk_sys) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  // ------------------------------------------------------------------ model
  // Per edge: the toggle value sampled (model synchronizer), the pulse, the
  // cycle counter, the slot and the words that must appear.
  logic [1:0] sync1 = 2'b00;
  logic [1:0] sync2 = 2'b00;
  logic [1:0] det = 2'b00;
  bit model_known = 1'b0;  // false until the synchronizer is flushed after power-up
  int model_count = 1;
  bit slot_full = 1'b0;
  logic [22:0] slot_word;
  bit started = 1'b0;
  int ready_pct = 100;
  int n_words = 0;
  int n_dropped = 0;
  int n_taken = 0;
  int n_saturated = 0;
  int n_multi_step = 0;
  int reset_cycles_left = 0;

  always @(posedge clk_sys) begin
    bit pulse;
    logic [22:0] word;
    // Outputs of the cycle before this edge.
    if (model_known) begin
      if (m_count_valid !== slot_full)
        fail($sformatf("m_count_valid %b, model %b", m_count_valid, slot_full));
      else if (slot_full && m_count_data !== slot_word)
        fail($sformatf("slot word %06h, model %06h", m_count_data, slot_word));
    end
    pulse = det != sync2;
    if (rst_sys) begin
      model_count = 1;
      slot_full = 1'b0;
      started = 1'b0;
    end else begin
      if (slot_full && m_count_ready) begin
        slot_full = 1'b0;
        n_taken++;
      end
      if (pulse) begin
        word = {started && (sync2 == gray_next(det)), sync2, 20'(model_count)};
        if (sync2 != gray_next(det)) n_multi_step++;
        n_words++;
        if (model_count == COUNT_MAX) n_saturated++;
        if (!slot_full) begin
          slot_full = 1'b1;
          slot_word = word;
        end else n_dropped++;
        latest_q.push_back(word);
        started = 1'b1;
        model_count = 1;
      end else if (model_count < COUNT_MAX) model_count++;
    end
    det   = sync2;
    sync2 = sync1;
    sync1 = window_index;
    if (rst_sys) begin
      if (reset_cycles_left > 0) reset_cycles_left--;
      if (reset_cycles_left == 0) model_known = 1'b1;
    end
    #1;
    m_count_ready <= ($urandom_range(1, 100) <= ready_pct);
  end

  // latest_count / latest_complete follow each word one edge later.
  logic [22:0] latest_q[$];
  always @(negedge clk_sys) begin
    if (model_known && !rst_sys) begin
      while (latest_q.size() > 1) void'(latest_q.pop_front());
      if (latest_q.size() == 1) begin
        if (latest_count !== latest_q[0][19:0] || latest_complete !== latest_q[0][22])
          fail($sformatf(
               "latest %05h/%b, model %05h/%b",
               latest_count,
               latest_complete,
               latest_q[0][19:0],
               latest_q[0][22]
               ));
      end
    end
    if (model_known && rst_sys && (latest_count !== 0 || latest_complete !== 0)) begin
      // Reset values appear from the first edge that samples rst_sys.
      if (reset_seen_edges > 0) fail("latest not 0 in rst_sys");
    end
  end
  int reset_seen_edges = 0;
  always @(posedge clk_sys) begin
    if (rst_sys) reset_seen_edges++;
    else reset_seen_edges = 0;
    if (rst_sys) latest_q = '{23'h0};
  end

  // ------------------------------------------------------------------ stimulus
  // Next Gray code: 00, 01, 11, 10, 00.
  function automatic logic [1:0] gray_next(input logic [1:0] g);
    return {g[0], ~g[1]};
  endfunction

  // The index moves half a cycle after an edge, by one step (a boundary)
  // or by several at once (boundaries missed, or rst_ref moving it to 00).
  task automatic move_index_after(input int cycles_n, input int steps);
    repeat (cycles_n) @(posedge clk_sys);
    #(CLK_HALF);
    for (int i = 0; i < steps; i++) window_index = gray_next(window_index);
  endtask

  task automatic move_toggle_after(input int cycles_n);
    move_index_after(cycles_n, 1);
  endtask

  task automatic pulse_reset(input int cycles_n);
    @(posedge clk_sys);
    #1;
    rst_sys = 1'b1;
    repeat (cycles_n) @(posedge clk_sys);
    #1;
    rst_sys = 1'b0;
  endtask

  initial begin
    int max_count;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    reset_cycles_left = SYNC_EDGES + 2;
    repeat (RST_MIN + 4) @(posedge clk_sys);
    #1;
    rst_sys   = 1'b0;
    // Directed: the shortest boundary spacing the block sees (16 clk_ref
    // cycles at 16 clk_sys a cycle is 256; the counter itself takes any),
    // equal and alternating spacings, with the slot always free.
    ready_pct = 100;
    for (int i = 0; i < 20; i++) move_toggle_after(3 + i);
    for (int i = 0; i < 20; i++) move_toggle_after(4000);
    // Random spacings and a slow taker: words are dropped when the slot is
    // full at the pulse.
    for (int i = 0; i < NUM_BOUNDARIES; i++) begin
      if (i % 500 == 0) ready_pct = int'($urandom_range(1, 100));
      move_toggle_after(int'($urandom_range(2, 300)));
      if ($urandom_range(0, 199) == 0) pulse_reset(int'($urandom_range(RST_MIN, 20)));
      // Two or three steps at once: an incomplete word.
      if ($urandom_range(0, 99) == 0)
        move_index_after(int'($urandom_range(2, 300)), int'($urandom_range(2, 3)));
      // Reset while an index change is in the synchronizer.
      if ($urandom_range(0, 199) == 0) begin
        move_toggle_after(1);
        pulse_reset(int'($urandom_range(RST_MIN, 6)));
      end
    end
    // Saturation: a boundary spacing above COUNT_MAX.
    ready_pct = 100;
    move_toggle_after(10);
    move_toggle_after(COUNT_MAX + 50);
    move_toggle_after(100);
    repeat (20) @(posedge clk_sys);
    max_count = n_saturated;
    $display("INFO words=%0d taken=%0d dropped=%0d saturated=%0d multi_step=%0d", n_words, n_taken,
             n_dropped, n_saturated, n_multi_step);
    if (n_multi_step == 0) fail("no multi-step index change: the case was not exercised");
    $display(
        "FIGURE count words checked against the model (index moved mid-cycle, exact): %0d, mismatches %0d (target 0)",
        n_words, errors);
    $display(
        "FIGURE saturated count words (spacing COUNT_MAX + 50): %0d (target >= 1, value COUNT_MAX)",
        max_count);
    if (max_count < 1) fail("no saturated count word");
    if (n_dropped == 0) fail("no word dropped on a full slot: the case was not exercised");
    if (errors == 0) $display("PASS tb_fmon_counter seed=%0d", seed);
    else $display("FAIL tb_fmon_counter seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
