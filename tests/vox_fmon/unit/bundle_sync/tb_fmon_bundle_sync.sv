// Unit test of the common vox_bundle_sync against doc/vox_fmon.rst, Bundle
// handshake, at the two widths the block uses (23 and 58 bits): independent
// source and destination clocks, random valid and ready, each side reset in
// operation, a word scoreboard (every sent word delivered once and in order,
// or discarded only by a destination reset) and the latency figures.

module tb_fmon_bundle_sync;

  localparam int NARROW = 23;
  localparam int WIDE = 58;
  localparam int RST_MIN = 4;
  localparam int STAGES = 2;
  localparam int NUM_PHASES = 24;
  localparam int PHASE_WORDS = 150;
  localparam int WATCHDOG_EDGES = 3_000_000;
  localparam int MAX_FAIL_LINES = 40;
  // Latency (doc): m_valid 2 or 3 destination edges after the sending edge;
  // the source free again 2 or 3 source edges after the taking edge. Both
  // are counted in edges, not time, so a clock whose period changes between
  // the take and the release is measured as the specification states it.
  localparam int LATENCY_MIN = 2;
  localparam int LATENCY_MAX = 3;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst = 1'b1;  // both resets at power-up (integration rules)
  logic dst_rst = 1'b1;
  longint src_half = 1250;
  longint dst_half = 20000;
  int errors = 0;
  bit trace = 1'b0;
  int tr_lane = 0;
  int seed = 1;
  longint edges = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $time, msg);
  endtask

  // Clocks with a random half period each phase; odd and even picoseconds
  // keep their edges apart. The half periods are never 0.
  /* verilator lint_off ZERODLY */
  initial
    forever begin
      #(src_half);
      src_clk = ~src_clk;
    end
  initial begin
    #(1);
    forever begin
      #(dst_half);
      dst_clk = ~dst_clk;
    end
  end
  /* verilator lint_on ZERODLY */
  always @(posedge src_clk or posedge dst_clk) begin
    edges++;
    if (edges > WATCHDOG_EDGES) begin
      $display("FAIL watchdog: %0d edges", edges);
      $finish;
    end
  end

  // One lane per width: stimulus, DUT and scoreboard.
  int src_valid_pct = 50;
  int dst_ready_pct = 50;
  int lat_fwd_max = 0;
  int lat_fwd_min = 99;
  int lat_free_max = 0;
  int lat_free_min = 99;
  int phase_no = 0;
  int n_ready = 0;
  int words_total = 0;
  int words_discarded = 0;
  int n_hs_at_reset_edge = 0;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam int W = (lane == 0) ? NARROW : WIDE;
    logic s_valid = 1'b0;
    logic [W-1:0] s_data = '0;
    logic m_ready = 1'b0;
    wire s_ready;
    wire m_valid;
    wire [W-1:0] m_data;

    vox_bundle_sync #(
        .WIDTH (W),
        .STAGES(STAGES)
    ) u_dut (
        .src_clk(src_clk),
        .src_rst(src_rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .dst_clk(dst_clk),
        .dst_rst(dst_rst),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );

    // Words sent and not yet delivered, with their sending time; a word may
    // be dropped from the head only when a destination reset covered it.
    logic [W-1:0] sent_q[$];
    longint sent_t[$];
    bit sent_dst_reset[$];
    logic [1:0] src_rst_hist = 2'b11;
    always @(posedge src_clk)
      if (trace && lane == tr_lane)
        $display(
            "TRACE src t=%0t rst=%b v=%b r=%b d=%h pend=%b take=%b q=%0d",
            $time,
            src_rst,
            s_valid,
            s_ready,
            s_data,
            pending,
            take_seen,
            sent_q.size()
        );
    always @(posedge dst_clk)
      if (trace && lane == tr_lane)
        $display(
            "TRACE dst t=%0t rst=%b mv=%b mr=%b md=%h", $time, dst_rst, m_valid, m_ready, m_data
        );
    bit pending = 1'b0;
    longint take_t = 0;
    bit dst_resetting = 1'b1;
    int dst_edges_out = 0;
    int src_edges_after_take = 0;
    bit take_disturbed = 1'b0;
    always @(posedge src_clk or posedge dst_clk) if (src_rst || dst_rst) take_disturbed = 1'b1;
    bit take_seen = 1'b0;
    longint dst_edges_since_send = 0;
    bit send_open = 1'b0;

    // Source side: the handshake, the source's release after a take, and a
    // word discarded by a destination reset (the source is freed without a
    // delivery).
    always @(posedge src_clk) begin
      bit hs;
      // A handshake at an edge that samples src_rst is no send (doc).
      hs = s_valid && s_ready && !src_rst;
      if (s_valid && s_ready && src_rst) n_hs_at_reset_edge++;
      // This edge is the n-th source edge after the take (the clocks never
      // share an edge). s_ready seen high here rose at the edge before.
      if (take_seen) src_edges_after_take++;
      if (s_ready && pending) begin
        if (take_seen && !take_disturbed) begin
          int freed;
          freed = src_edges_after_take - 1;
          if (freed > lat_free_max) lat_free_max = freed;
          if (freed < lat_free_min) lat_free_min = freed;
          if ((freed > LATENCY_MAX || freed < LATENCY_MIN) && trace)
            $display(
                "TRACE free lane %0d take %0t now %0t after %0d source edges",
                lane,
                take_t,
                $time,
                freed
            );
          n_ready++;
        end else if (take_seen) begin
          // A reset since the take: not measured.
        end else if (sent_q.size() > 0 && sent_dst_reset[0]) begin
          void'(sent_q.pop_front());
          void'(sent_t.pop_front());
          void'(sent_dst_reset.pop_front());
          words_discarded++;
          send_open = 1'b0;
        end else fail($sformatf("lane %0d: source freed with no word taken", lane));
        pending   = 1'b0;
        take_seen = 1'b0;
      end
      if (hs) begin
        if (src_rst_hist[0])
          fail($sformatf(
               "lane %0d: s_ready high after an edge that sampled src_rst, or one edge after release",
               lane
               ));
        if (pending) fail($sformatf("lane %0d: handshake while a word is pending", lane));
        sent_q.push_back(s_data);
        sent_t.push_back($time);
        sent_dst_reset.push_back(dst_rst || dst_resetting);
        pending = 1'b1;
        send_open = 1'b1;
        dst_edges_since_send = 0;
        words_total++;
      end
      // s_ready is low from the first edge that samples src_rst to one edge
      // after release.
      src_rst_hist = {src_rst_hist[0], src_rst};
      #1;
      if (!s_valid || hs) begin
        s_valid <= ($urandom_range(1, 100) <= src_valid_pct);
        s_data  <= {$urandom, $urandom};
      end
    end

    // Destination side.
    always @(posedge dst_clk) begin
      if (send_open) dst_edges_since_send++;
      if (dst_rst && m_valid) fail($sformatf("lane %0d: m_valid in destination reset", lane));
      if (dst_rst) foreach (sent_dst_reset[i]) sent_dst_reset[i] = 1'b1;
      // A request that rises before the destination has seen it low out of
      // reset may be discarded too: two edges after release, allowing the
      // synchronizer.
      if (dst_rst) begin
        dst_resetting = 1'b1;
        dst_edges_out = 0;
      end else if (dst_resetting) begin
        dst_edges_out++;
        if (dst_edges_out > LATENCY_MAX) dst_resetting = 1'b0;
      end
      if (m_valid && !dst_rst) begin
        // m_valid seen at this edge rose at the edge before.
        if (send_open) begin
          if (dst_edges_since_send - 1 > lat_fwd_max) lat_fwd_max = int'(dst_edges_since_send - 1);
          if (dst_edges_since_send - 1 < lat_fwd_min) lat_fwd_min = int'(dst_edges_since_send - 1);
          send_open = 1'b0;
        end
        if (sent_q.size() == 0) fail($sformatf("lane %0d: m_valid with no word sent", lane));
        else if (m_data !== sent_q[0])
          fail($sformatf(
               "lane %0d: m_data %h, oldest word sent %h at %0t", lane, m_data, sent_q[0], sent_t[0]
               ));
        if (m_ready && sent_q.size() > 0) begin
          void'(sent_q.pop_front());
          void'(sent_t.pop_front());
          void'(sent_dst_reset.pop_front());
          take_seen = 1'b1;
          take_t = $time;
          src_edges_after_take = 0;
          take_disturbed = 1'b0;
        end
      end
      #1;
      m_ready <= ($urandom_range(1, 100) <= dst_ready_pct);
    end

    // No word may wait forever: the oldest pending word must be delivered
    // within a bound of destination and source edges.
    always @(posedge src_clk) begin
      if (sent_t.size() > 0 && $time - sent_t[0] > 40 * (src_half + dst_half) + 1000 * dst_half * (100 / (dst_ready_pct + 1)))
        fail($sformatf("lane %0d: word %h sent at %0t not delivered", lane, sent_q[0], sent_t[0]));
    end
  end

  function automatic longint rand_ps(input longint max_ps);
    return longint'($urandom_range(0, 32'(max_ps)));
  endfunction

  task automatic reset_src(input int n);
    @(posedge src_clk);
    #1;
    src_rst = 1'b1;
    repeat (n) @(posedge src_clk);
    #1;
    src_rst = 1'b0;
  endtask

  task automatic reset_dst(input int n);
    @(posedge dst_clk);
    #1;
    dst_rst = 1'b1;
    repeat (n) @(posedge dst_clk);
    #1;
    dst_rst = 1'b0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    // Power-up order (doc/vox_fmon.rst, Bundle handshake): the source reset
    // counts down only after STAGES + 1 destination edges in reset.
    fork
      begin
        repeat (STAGES + 1) @(posedge dst_clk);
        reset_src(RST_MIN + 2);
      end
      reset_dst(RST_MIN + 2);
    join
    // Phase 0: a fast source into a slow destination (clk_sys to clk_ref,
    // as in the block), always valid and ready; then random ratios.
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      int start;
      start = words_total;
      phase_no = phase;
      if (phase > 0) begin
        src_half = 2 * longint'($urandom_range(200, 25000));
        dst_half = 2 * longint'($urandom_range(200, 25000));
        src_valid_pct = int'($urandom_range(10, 100));
        dst_ready_pct = int'($urandom_range(10, 100));
      end else begin
        src_valid_pct = 100;
        dst_ready_pct = 100;
      end
      fork
        begin
          while (words_total - start < PHASE_WORDS) @(posedge src_clk);
        end
        begin
          if (phase % 3 == 1) begin
            repeat ($urandom_range(5, 200)) @(posedge src_clk);
            reset_src(int'($urandom_range(RST_MIN, 20)));
          end
          if (phase % 3 == 2) begin
            repeat ($urandom_range(5, 200)) @(posedge dst_clk);
            reset_dst(int'($urandom_range(RST_MIN, 20)));
          end
        end
      join
    end
    // Destination resets against a source that always has a word and a
    // slow taker: requests rise around the destination's release.
    phase_no = NUM_PHASES;
    src_half = 16236;
    dst_half = 37460;
    src_valid_pct = 100;
    dst_ready_pct = 10;
    for (int i = 0; i < 300; i++) begin
      if (i >= 100) begin
        // Random clocks as well (a reset since a take leaves that take out
        // of the latency figure).
        phase_no = NUM_PHASES + i;
        src_half = 2 * longint'($urandom_range(200, 25000));
        dst_half = 2 * longint'($urandom_range(200, 25000));
        dst_ready_pct = int'($urandom_range(0, 100));
      end
      repeat ($urandom_range(1, 12)) @(posedge dst_clk);
      // A random offset within a source cycle, never 0.
      /* verilator lint_off ZERODLY */
      #(2 * rand_ps(src_half) + 2);
      /* verilator lint_on ZERODLY */
      reset_dst(int'($urandom_range(RST_MIN, 6)));
    end
    src_valid_pct = 0;
    dst_ready_pct = 100;
    repeat (20) @(posedge dst_clk);
    repeat (20) @(posedge src_clk);
    if (g_lane[0].sent_q.size() != 0 || g_lane[1].sent_q.size() != 0)
      fail("words left undelivered at the end");
    $display("INFO words=%0d discarded_by_destination_reset=%0d handshakes_at_first_reset_edge=%0d",
             words_total, words_discarded, n_hs_at_reset_edge);
    $display("FIGURE request to m_valid: %0d to %0d destination edges (target %0d to %0d)",
             lat_fwd_min, lat_fwd_max, LATENCY_MIN, LATENCY_MAX);
    $display("FIGURE take to s_ready, over %0d takes: %0d to %0d source edges (target %0d to %0d)",
             n_ready, lat_free_min, lat_free_max, LATENCY_MIN, LATENCY_MAX);
    if (lat_fwd_max > LATENCY_MAX || lat_fwd_min < LATENCY_MIN)
      fail("request latency outside 2..3");
    if (n_ready == 0) fail("no take measured for the source release");
    else if (lat_free_max > LATENCY_MAX || lat_free_min < LATENCY_MIN)
      fail("source freed outside 2..3 source edges after the take");
    if (errors == 0) $display("PASS tb_fmon_bundle_sync seed=%0d", seed);
    else $display("FAIL tb_fmon_bundle_sync seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
