// Unit test of the common vox_bundle_sync against doc/vox_common.rst, Bundle
// handshake, at the two widths vox_fmon uses (23 and 74 bits): independent
// clocks, random valid and ready, resets of either side in operation, in
// both orders, overlapping, nested and alone; directed cases that produce
// each fate; a scoreboard of each send's fate and the timing table's figures.

module tb_fmon_bundle_sync;

  localparam int NARROW = 23;
  localparam int WIDE = 74;
  localparam int STAGES = 2;
  localparam int NUM_PHASES = 64;
  localparam int PHASE_WORDS = 60;
  localparam int WATCHDOG_EDGES = 4_000_000;
  localparam int MAX_FAIL_LINES = 40;
  // Timing (STAGES 2), each step one more edge when a synchronizer resolves
  // late: send to m_valid 2 destination edges, take to s_delivered 2 source
  // edges, s_delivered to the acknowledge low 3 destination edges, the
  // acknowledge low to s_ready 4 source edges.
  localparam int LAT_SEND = 2;
  localparam int LAT_DELIVER = 2;
  localparam int LAT_ACK_LOW = 3;
  localparam int LAT_READY = 4;
  // Reset patterns of a phase.
  localparam int RP_NONE = 0;
  localparam int RP_SRC = 1;
  localparam int RP_DST = 2;
  localparam int RP_SRC_THEN_DST = 3;  // overlapping, the destination's ends last
  localparam int RP_SRC_AROUND_DST = 4;  // the destination's inside the source's
  localparam int RP_DST_THEN_SRC = 5;
  localparam int RP_DST_AROUND_SRC = 6;
  localparam int RP_TOGETHER = 7;
  localparam int NUM_PATTERNS = 8;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst = 1'b1;
  logic dst_rst = 1'b1;
  longint src_half = 1250;
  longint dst_half = 20000;
  int errors = 0;
  bit trace = 1'b0;
  longint trace_from = 0;
  longint trace_to = 0;
  int trace_lane = 0;
  int seed = 1;
  longint edges = 0;
  int pattern_runs[NUM_PATTERNS];

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $time, msg);
  endtask

  // Clocks with a random even half period each phase; the source's edges
  // fall on even picoseconds and the destination's on odd ones, so they
  // never meet.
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

  int src_valid_pct = 50;
  int dst_ready_pct = 50;
  int words_total = 0;
  int n_delivered = 0;
  int n_dropped = 0;
  int n_src_reset_taken = 0;
  int n_src_reset_lost = 0;
  int lat_min[4] = '{99, 99, 99, 99};
  int lat_max[4] = '{0, 0, 0, 0};
  int lat_n[4] = '{0, 0, 0, 0};
  // Time of the last reset edge of either side, for the figures.
  longint last_reset_t = 0;
  always @(posedge src_clk) if (src_rst) last_reset_t = $time;
  // Edges since the destination's registered reset was last high: one
  // destination edge after the last edge that sampled dst_rst.
  int dst_edges_since_dst_rst = 0;
  int src_edges_since_dst_rst_reg = 0;
  always @(posedge dst_clk)
    if (dst_rst) begin
      last_reset_t = $time;
      dst_edges_since_dst_rst = 0;
    end else dst_edges_since_dst_rst++;
  always @(posedge src_clk)
    if (dst_edges_since_dst_rst <= 1) src_edges_since_dst_rst_reg = 0;
    else src_edges_since_dst_rst_reg++;

  task automatic lat(input int which, input int value);
    if (value < lat_min[which]) lat_min[which] = value;
    if (value > lat_max[which]) lat_max[which] = value;
    lat_n[which]++;
  endtask

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    localparam int W = (lane == 0) ? NARROW : WIDE;
    logic s_valid = 1'b0;
    logic [W-1:0] s_data = '0;
    logic m_ready = 1'b0;
    wire s_ready;
    wire s_delivered;
    wire s_dropped;
    wire m_valid;
    wire [W-1:0] m_data;

    vox_bundle_sync #(
        .WIDTH (W),
        .STAGES(STAGES)
    ) u_dut (
        .src_clk    (src_clk),
        .src_rst    (src_rst),
        .s_valid    (s_valid),
        .s_ready    (s_ready),
        .s_data     (s_data),
        .s_delivered(s_delivered),
        .s_dropped  (s_dropped),
        .dst_clk    (dst_clk),
        .dst_rst    (dst_rst),
        .m_valid    (m_valid),
        .m_ready    (m_ready),
        .m_data     (m_data)
    );

    // The current word: the last one sent. The source sends again only once
    // it is resolved, so at most one word is live.
    bit have_word = 1'b0;
    logic [W-1:0] cur_data;
    longint cur_seq = 0;
    longint cur_sent_t = 0;
    bit cur_taken = 1'b0;
    bit cur_dropped = 1'b0;  // s_dropped reported
    bit cur_resolved = 1'b0;  // the source knows its fate or forgot it
    bit cur_src_reset = 1'b0;  // src_rst while in flight
    bit cur_dst_reset = 1'b0;  // dst_rst while in flight
    bit cur_offered = 1'b0;
    bit cur_dst_reset_after_offer = 1'b0;
    int cur_pulses = 0;
    bit src_reset_seen = 1'b0;
    bit dst_reset_seen = 1'b0;
    // Latency bookkeeping, in edges of each clock.
    int dst_edges_since_send = -1;
    int src_edges_since_take = -1;
    int dst_edges_since_deliver = -1;
    int src_edges_since_ack_low = -1;
    bit held_prev = 1'b0;
    logic [W-1:0] held_data;

    // The acknowledge is internal; it is watched for the timing table only.
    // It falls at a destination edge, after that edge's count above.
    always @(negedge u_dut.dst_ack_reg) begin
      if (dst_edges_since_deliver >= 0 && cur_sent_t > last_reset_t) begin
        lat(2, dst_edges_since_deliver);
        src_edges_since_ack_low = 0;
      end
      dst_edges_since_deliver = -1;
    end

    always @(posedge src_clk)
      if (trace && $time >= trace_from && $time <= trace_to && lane == trace_lane)
        $display(
            "TRACE src t=%0t rst=%b code=%b echo=%b ack=%b dstrst=%b v=%b r=%b dlv=%b drp=%b",
            $time,
            src_rst,
            u_dut.code_reg,
            u_dut.echo_seen,
            u_dut.ack_seen,
            u_dut.dst_rst_seen,
            s_valid,
            s_ready,
            s_delivered,
            s_dropped
        );
    always @(posedge dst_clk)
      if (trace && $time >= trace_from && $time <= trace_to && lane == trace_lane)
        $display(
            "TRACE dst t=%0t rst=%b seen=%b armed=%b held=%b ack=%b echo=%b mv=%b mr=%b",
            $time,
            dst_rst,
            u_dut.code_seen,
            u_dut.armed_reg,
            u_dut.held_reg,
            u_dut.dst_ack_reg,
            u_dut.echo_reg,
            m_valid,
            m_ready
        );

    // The current word's fate as the directed cases name it.
    function automatic string fate();
      if (!have_word) return "no word";
      if (!cur_src_reset && cur_resolved && cur_pulses == 1 && cur_taken && !cur_dropped)
        return "s_delivered";
      if (!cur_src_reset && cur_resolved && cur_pulses == 1 && !cur_taken && cur_dropped)
        return "s_dropped";
      if (cur_src_reset && cur_pulses == 0 && cur_taken) return "taken, source reset";
      if (cur_src_reset && cur_pulses == 0 && !cur_taken && !cur_offered)
        return "lost, source reset";
      return $sformatf(
          "resolved %0b taken %0b dropped %0b offered %0b source reset %0b pulses %0d",
          cur_resolved,
          cur_taken,
          cur_dropped,
          cur_offered,
          cur_src_reset,
          cur_pulses
      );
    endfunction

    // The previous word's fate once it can no longer change: at a new send
    // and at the end.
    task automatic close_word();
      if (!have_word) return;
      if (!cur_src_reset && cur_pulses != 1)
        fail($sformatf("lane %0d: word %0d ended with %0d outcome pulses", lane, cur_seq, cur_pulses
             ));
      if (!cur_src_reset && !cur_dst_reset && !cur_taken)
        fail($sformatf("lane %0d: word %0d not delivered, no reset in flight", lane, cur_seq));
      // Source reset in flight: delivered once if the destination offered
      // it, else dropped.
      if (cur_src_reset && cur_offered && !cur_dst_reset_after_offer && !cur_taken)
        fail($sformatf("lane %0d: word %0d offered, then lost with the source reset", lane, cur_seq
             ));
      if (cur_src_reset && !cur_dst_reset) begin
        if (cur_taken) n_src_reset_taken++;
        else n_src_reset_lost++;
      end
    endtask

    always @(posedge src_clk) begin
      bit send;
      send = s_valid && s_ready && !src_rst;
      if (src_rst) src_reset_seen = 1'b1;
      if (src_reset_seen) begin
        // s_ready is 0 at an edge that samples src_rst: no send there.
        if (s_ready && !src_rst && have_word && !cur_resolved)
          fail($sformatf("lane %0d: s_ready while word %0d is unresolved", lane, cur_seq));
        if (s_delivered && s_dropped) fail($sformatf("lane %0d: both outcome pulses", lane));
        if (!src_rst && (s_delivered || s_dropped)) begin
          if (!have_word || cur_resolved)
            fail($sformatf("lane %0d: outcome pulse with no word in flight", lane));
          else begin
            cur_pulses++;
            cur_resolved = 1'b1;
            if (s_delivered) begin
              if (!cur_taken)
                fail($sformatf("lane %0d: s_delivered for word %0d, never taken", lane, cur_seq));
              n_delivered++;
              if (src_edges_since_take >= 0 && cur_sent_t > last_reset_t)
                lat(1, src_edges_since_take);
              dst_edges_since_deliver = 0;
            end else begin
              if (cur_taken)
                fail($sformatf("lane %0d: s_dropped for word %0d, which was taken", lane, cur_seq));
              cur_dropped = 1'b1;
              n_dropped++;
            end
          end
        end
        if (src_rst && have_word && !cur_resolved) begin
          cur_src_reset = 1'b1;
          cur_resolved  = 1'b1;
        end
        if (src_edges_since_take >= 0) src_edges_since_take++;
        if (src_edges_since_ack_low >= 0) begin
          src_edges_since_ack_low++;
          if (s_ready) begin
            if (cur_sent_t > last_reset_t) lat(3, src_edges_since_ack_low - 1);
            src_edges_since_ack_low = -1;
          end
        end
        if (send) begin
          close_word();
          have_word = 1'b1;
          cur_data  = s_data;
          cur_seq++;
          cur_sent_t = $time;
          cur_taken = 1'b0;
          cur_dropped = 1'b0;
          cur_resolved = 1'b0;
          cur_src_reset = 1'b0;
          // A destination reset that ended shortly before the send may
          // reach the source only after it (register, catch, synchronizer).
          cur_dst_reset = dst_rst || dst_edges_since_dst_rst <= 1 || src_edges_since_dst_rst_reg <= 6;
          cur_offered = 1'b0;
          cur_dst_reset_after_offer = 1'b0;
          cur_pulses = 0;
          dst_edges_since_send = 0;
          src_edges_since_take = -1;
          words_total++;
        end
      end
      #1;
      if (!s_valid || send) begin
        s_valid <= ($urandom_range(1, 100) <= src_valid_pct);
        s_data  <= W'({$urandom, $urandom, $urandom});
      end
    end

    always @(posedge dst_clk) begin
      bit take;
      take = m_valid && m_ready && !dst_rst;
      if (dst_rst) dst_reset_seen = 1'b1;
      if (dst_rst && m_valid) fail($sformatf("lane %0d: m_valid under dst_rst", lane));
      if (dst_reset_seen && src_reset_seen) begin
        if (held_prev && !dst_rst && (!m_valid || m_data !== held_data))
          fail($sformatf("lane %0d: offered word withdrawn or changed before m_ready", lane));
        if (dst_rst && have_word && !cur_taken) begin
          cur_dst_reset = 1'b1;
          if (cur_offered) cur_dst_reset_after_offer = 1'b1;
        end
        if (m_valid && !dst_rst) begin
          if (!have_word) fail($sformatf("lane %0d: m_valid before any send", lane));
          else if (cur_taken || cur_dropped)
            fail($sformatf(
                 "lane %0d: word %0d offered again (taken %0b, dropped %0b)",
                 lane,
                 cur_seq,
                 cur_taken,
                 cur_dropped
                 ));
          else if (m_data !== cur_data)
            fail($sformatf("lane %0d: m_data %h, word %0d sent %h", lane, m_data, cur_seq, cur_data
                 ));
          if (have_word && !cur_offered) begin
            cur_offered = 1'b1;
            if (dst_edges_since_send >= 0 && cur_sent_t > last_reset_t + 8 * (src_half + dst_half))
              lat(0, dst_edges_since_send);
          end
        end
        if (take && have_word && !cur_taken && !cur_dropped) begin
          cur_taken = 1'b1;
          src_edges_since_take = 0;
        end
        if (dst_edges_since_send >= 0) dst_edges_since_send++;
        if (dst_edges_since_deliver >= 0) dst_edges_since_deliver++;
      end
      held_prev = m_valid && !m_ready && !dst_rst;
      held_data = m_data;
      #1;
      m_ready <= ($urandom_range(1, 100) <= dst_ready_pct);
    end

    // No word waits for ever while neither side resets: resolved within a
    // bound of edges of both clocks (the destination's ready allowing).
    always @(posedge src_clk) begin
      if (have_word && !cur_resolved && cur_sent_t > last_reset_t
          && $time - cur_sent_t > 40 * (src_half + dst_half) * (100 / (dst_ready_pct + 1) + 1))
        fail($sformatf("lane %0d: word %0d sent at %0t not resolved", lane, cur_seq, cur_sent_t));
    end
  end

  task automatic reset_src(input int n);
    @(posedge src_clk);
    #2;
    src_rst = 1'b1;
    repeat (n) @(posedge src_clk);
    #2;
    src_rst = 1'b0;
  endtask

  task automatic reset_dst(input int n);
    @(posedge dst_clk);
    #2;
    dst_rst = 1'b1;
    repeat (n) @(posedge dst_clk);
    #2;
    dst_rst = 1'b0;
  endtask

  // Edges of a clock that span about t picoseconds.
  function automatic int edges_for(input longint t, input longint half);
    longint n = t / (2 * half);
    return (n < 1) ? 1 : int'(n);
  endfunction

  // The delays below are never 0 (at least 2 ps).
  /* verilator lint_off ZERODLY */
  task automatic reset_pattern(input int pattern);
    int n_src = int'($urandom_range(1, 20));
    int n_dst = int'($urandom_range(1, 20));
    longint t_src = 2 * src_half * n_src;
    longint t_dst = 2 * dst_half * n_dst;
    pattern_runs[pattern]++;
    case (pattern)
      RP_SRC:  reset_src(n_src);
      RP_DST:  reset_dst(n_dst);
      RP_SRC_THEN_DST, RP_SRC_AROUND_DST: begin
        // The destination's reset rises inside the source's; it ends after
        // it or inside it.
        if (pattern == RP_SRC_AROUND_DST) begin
          n_src = n_src + 4 * edges_for(t_dst, src_half);
          t_src = 2 * src_half * n_src;
        end
        fork
          reset_src(n_src);
          begin
            #(2 * longint'($urandom_range(0, 32'(t_src / 4))) + 2);
            if (pattern == RP_SRC_THEN_DST) n_dst = n_dst + edges_for(t_src, dst_half);
            reset_dst(n_dst);
          end
        join
      end
      RP_DST_THEN_SRC, RP_DST_AROUND_SRC: begin
        if (pattern == RP_DST_AROUND_SRC) begin
          n_dst = n_dst + 4 * edges_for(t_src, dst_half);
          t_dst = 2 * dst_half * n_dst;
        end
        fork
          reset_dst(n_dst);
          begin
            #(2 * longint'($urandom_range(0, 32'(t_dst / 4))) + 2);
            if (pattern == RP_DST_THEN_SRC) n_src = n_src + edges_for(t_dst, src_half);
            reset_src(n_src);
          end
        join
      end
      RP_TOGETHER:
      fork
        reset_src(n_src);
        reset_dst(n_dst);
      join
      default: ;
    endcase
  endtask
  /* verilator lint_on ZERODLY */

  // Directed cases: one word on both lanes per case, each fate of the
  // specification's table "What the source learns" produced at a chosen
  // edge. The stimulus stays the lanes' own: valid and ready percentages of
  // 0 and 100 make it deterministic.
  longint dir_sent_t = 0;
  longint dir_seq[2];

  task automatic set_clocks(input longint src_h, input longint dst_h);
    src_half = src_h;
    dst_half = dst_h;
  endtask

  function automatic bit lanes_idle();
    return !g_lane[0].s_valid && g_lane[0].s_ready && !g_lane[0].m_valid
        && (!g_lane[0].have_word || g_lane[0].cur_resolved)
        && !g_lane[1].s_valid && g_lane[1].s_ready && !g_lane[1].m_valid
        && (!g_lane[1].have_word || g_lane[1].cur_resolved);
  endfunction

  // No word to send, every word taken; then both lanes idle, with no
  // destination reset near enough to count as one in flight at the next send.
  task automatic settle(input string name);
    int waited = 0;
    src_valid_pct = 0;
    dst_ready_pct = 100;
    repeat (12) @(posedge dst_clk);
    repeat (12) @(posedge src_clk);
    while (!lanes_idle() && waited < 4000) begin
      @(posedge src_clk);
      #2;
      waited++;
    end
    if (!lanes_idle()) fail($sformatf("directed %s: the lanes are not idle", name));
  endtask

  // The delays below are never 0 (at least 2 ps).
  /* verilator lint_off ZERODLY */
  // dst_rst raised 2 ps after the current destination edge and held for n
  // destination edges.
  task automatic dst_reset_now(input int n);
    #2;
    dst_rst = 1'b1;
    repeat (n) @(posedge dst_clk);
    #2;
    dst_rst = 1'b0;
  endtask

  // One word on each lane, sent at the second source edge after a
  // destination edge (both lanes are idle, so s_ready is high there).
  // s_valid rises 1 ps after the first of these source edges and falls 1 ps
  // after the send. With dst_reset_after >= 0, a one-edge destination reset
  // starts that many destination edges after the first source edge, to lie
  // between it and the send (a source 8x slower).
  task automatic send_one(input string name, input int dst_reset_after = -1);
    longint t_dst_reset = 0;
    dir_seq[0] = g_lane[0].cur_seq;
    dir_seq[1] = g_lane[1].cur_seq;
    @(posedge dst_clk);
    @(posedge src_clk);
    src_valid_pct = 100;
    #2;
    src_valid_pct = 0;
    if (dst_reset_after >= 0) begin
      repeat (dst_reset_after) @(posedge dst_clk);
      t_dst_reset = $time;
      dst_reset_now(1);
    end
    @(posedge src_clk);
    dir_sent_t = $time;
    #2;
    if (dst_reset_after >= 0 && dir_sent_t - t_dst_reset >= 2 * src_half)
      fail($sformatf(
           "directed %s: the destination reset is not in the source cycle before the send", name));
    if (g_lane[0].cur_seq != dir_seq[0] + 1 || g_lane[0].cur_sent_t != dir_sent_t
        || g_lane[1].cur_seq != dir_seq[1] + 1 || g_lane[1].cur_sent_t != dir_sent_t)
      fail($sformatf("directed %s: no send at t=%0t", name, dir_sent_t));
  endtask

  // Waits, one destination edge at a time, until both lanes have offered
  // (or taken) the directed word; returns 2 ps after that edge.
  task automatic wait_dst_until(input string name, input bit for_take);
    int waited = 0;
    do begin
      @(posedge dst_clk);
      #2;
      waited++;
    end while (!(for_take ? g_lane[0].cur_taken && g_lane[1].cur_taken :
                 g_lane[0].cur_offered && g_lane[1].cur_offered) && waited < 12);
    if (!(for_take ? g_lane[0].cur_taken && g_lane[1].cur_taken :
                     g_lane[0].cur_offered && g_lane[1].cur_offered))
      fail($sformatf(
           "directed %s: word not %s within 12 destination edges",
           name,
           for_take ? "taken" : "offered"
           ));
  endtask

  // src_rst raised 2 ps after the current source edge, so that the next
  // edge samples it, and held for n source edges; checks how many
  // destination edges passed between the send and the first edge that
  // sampled src_rst (the destination's chance to sample the word), unless
  // exp_dst_edges is negative.
  task automatic src_reset_now(input string name, input int n, input int exp_dst_edges);
    #2;
    src_rst = 1'b1;
    @(posedge src_clk);
    #2;
    if (exp_dst_edges >= 0 && (g_lane[0].dst_edges_since_send != exp_dst_edges
        || g_lane[1].dst_edges_since_send != exp_dst_edges))
      fail($sformatf(
           "directed %s: %0d/%0d destination edges from the send to src_rst, meant %0d",
           name,
           g_lane[0].dst_edges_since_send,
           g_lane[1].dst_edges_since_send,
           exp_dst_edges
           ));
    repeat (n - 1) @(posedge src_clk);
    #2;
    src_rst = 1'b0;
  endtask

  /* verilator lint_on ZERODLY */

  task automatic expect_fate(input string name, input string exp_fate);
    string fate0 = g_lane[0].fate();
    string fate1 = g_lane[1].fate();
    if (g_lane[0].cur_seq != dir_seq[0] + 1 || g_lane[1].cur_seq != dir_seq[1] + 1)
      fail($sformatf("directed %s: more than one word sent", name));
    if (fate0 != exp_fate || fate1 != exp_fate)
      fail($sformatf(
           "directed %s: word sent at t=%0t: lane 0 %s, lane 1 %s; specified %s",
           name,
           dir_sent_t,
           fate0,
           fate1,
           exp_fate
           ));
    else $display("INFO directed %s: %s", name, exp_fate);
  endtask

  task automatic directed_cases();
    string name;
    // No reset: delivered once, s_delivered; a slow destination (8x) and a
    // slow source (8x).
    name = "no reset, destination 8x slower";
    set_clocks(1250, 10000);
    settle(name);
    send_one(name);
    settle(name);
    expect_fate(name, "s_delivered");
    name = "no reset, source 8x slower";
    set_clocks(10000, 1250);
    settle(name);
    send_one(name);
    settle(name);
    expect_fate(name, "s_delivered");

    // Destination reset in flight, word never taken: dropped, s_dropped.
    // Raised right after the send, before the slow destination samples it.
    name = "destination reset before the word is seen";
    set_clocks(1250, 10000);
    settle(name);
    send_one(name);
    dst_reset_now(2);
    settle(name);
    expect_fate(name, "s_dropped");
    // The word offered and held (m_ready low), then the destination reset.
    name = "destination reset while the word is offered";
    settle(name);
    dst_ready_pct = 0;
    repeat (2) @(posedge dst_clk);
    send_one(name);
    wait_dst_until(name, 1'b0);
    repeat (2) @(posedge dst_clk);
    dst_reset_now(2);
    settle(name);
    expect_fate(name, "s_dropped");
    // Taken, then the destination reset at the next destination edge, well
    // before the slow source sees the acknowledge: delivered, s_delivered.
    name = "destination reset the edge after the take";
    set_clocks(10000, 1250);
    settle(name);
    send_one(name);
    wait_dst_until(name, 1'b1);
    dst_reset_now(2);
    settle(name);
    expect_fate(name, "s_delivered");

    // A destination reset just before the send, seen by the source only
    // after it: the destination re-arms on the code from before the send,
    // offers the word and takes it before it sees the cancel; the source
    // turns to cancel first and then sees the acknowledge: s_delivered.
    name = "destination reset just before the send, taken after it";
    set_clocks(10000, 1250);
    settle(name);
    send_one(name, 3);
    settle(name);
    expect_fate(name, "s_delivered");

    // Source reset one and two source edges after the send, the destination
    // 8x slower, so no destination edge falls between the send and the
    // reset: the destination never samples the word; dropped, neither pulse.
    name = "source reset 1 source edge after the send";
    set_clocks(1250, 10000);
    settle(name);
    send_one(name);
    src_reset_now(name, 3, 0);
    settle(name);
    expect_fate(name, "lost, source reset");
    name = "source reset 2 source edges after the send";
    settle(name);
    send_one(name);
    @(posedge src_clk);
    src_reset_now(name, 3, 0);
    settle(name);
    expect_fate(name, "lost, source reset");
    // Source reset just after the destination's code synchronizer sampled
    // the word, before it is offered: offered after the reset and
    // delivered once, neither pulse.
    name = "source reset after the destination sampled the word";
    settle(name);
    send_one(name);
    @(posedge dst_clk);
    @(posedge src_clk);
    src_reset_now(name, 3, 1);
    settle(name);
    expect_fate(name, "taken, source reset");
    // Source reset while the word is offered and held (m_ready low): taken
    // once m_ready rises, neither pulse.
    name = "source reset while the word is offered";
    settle(name);
    dst_ready_pct = 0;
    repeat (2) @(posedge dst_clk);
    send_one(name);
    wait_dst_until(name, 1'b0);
    @(posedge src_clk);
    src_reset_now(name, 3, -1);
    repeat (6) @(posedge dst_clk);
    if (g_lane[0].cur_taken || g_lane[1].cur_taken)
      fail($sformatf("directed %s: taken with m_ready low", name));
    settle(name);
    expect_fate(name, "taken, source reset");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($value$plusargs("trace_lane=%d", trace_lane));
    // Power-up: both resets, released in an order the seed picks.
    fork
      reset_dst(int'($urandom_range(1, 6)));
      begin
        if (seed % 2 == 1) repeat ($urandom_range(1, 8)) @(posedge dst_clk);
        reset_src(int'($urandom_range(1, 6)));
      end
    join
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      int start;
      int pattern;
      start = words_total;
      if (phase > 0) begin
        src_half = 2 * longint'($urandom_range(200, 25000));
        dst_half = 2 * longint'($urandom_range(200, 25000));
        src_valid_pct = int'($urandom_range(10, 100));
        dst_ready_pct = int'($urandom_range(10, 100));
      end else begin
        // A fast source into a slow destination (clk_sys to clk_ref).
        src_half = 1250;
        dst_half = 20000;
        src_valid_pct = 100;
        dst_ready_pct = 100;
      end
      pattern = (phase < 2 * NUM_PATTERNS) ? phase % NUM_PATTERNS :
          int'($urandom_range(0, NUM_PATTERNS - 1));
      fork
        begin
          while (words_total - start < PHASE_WORDS) @(posedge src_clk);
        end
        begin
          repeat ($urandom_range(5, 60)) @(posedge src_clk);
          reset_pattern(pattern);
        end
      join
    end
    // Short destination resets against a source that always has a word and
    // a slow taker: resets around takes and around the destination's release.
    src_valid_pct = 100;
    for (int i = 0; i < 300; i++) begin
      src_half = 2 * longint'($urandom_range(200, 25000));
      dst_half = 2 * longint'($urandom_range(200, 25000));
      dst_ready_pct = int'($urandom_range(0, 100));
      repeat ($urandom_range(1, 12)) @(posedge dst_clk);
      /* verilator lint_off ZERODLY */
      #(2 * longint'($urandom_range(0, 32'(src_half))) + 2);
      /* verilator lint_on ZERODLY */
      if (i % 3 == 2) reset_pattern(int'($urandom_range(1, NUM_PATTERNS - 1)));
      else reset_dst(int'($urandom_range(1, 3)));
    end
    $display(
        "INFO random part: words=%0d delivered=%0d dropped=%0d source-reset taken/dropped=%0d/%0d",
        words_total, n_delivered, n_dropped, n_src_reset_taken, n_src_reset_lost);
    directed_cases();
    // Quiet end: every word resolved.
    src_valid_pct = 0;
    dst_ready_pct = 100;
    repeat (40) @(posedge dst_clk);
    repeat (40) @(posedge src_clk);
    g_lane[0].close_word();
    g_lane[1].close_word();
    if (g_lane[0].have_word && !g_lane[0].cur_resolved || g_lane[1].have_word && !g_lane[1].cur_resolved)
      fail("a word unresolved at the end");
    $display(
        "INFO words=%0d delivered=%0d dropped=%0d source-reset taken/dropped=%0d/%0d patterns=%p",
        words_total, n_delivered, n_dropped, n_src_reset_taken, n_src_reset_lost, pattern_runs);
    $display("FIGURE send to m_valid: %0d to %0d destination edges over %0d (target %0d or %0d)",
             lat_min[0], lat_max[0], lat_n[0], LAT_SEND, LAT_SEND + 1);
    $display("FIGURE take to s_delivered: %0d to %0d source edges over %0d (target %0d or %0d)",
             lat_min[1], lat_max[1], lat_n[1], LAT_DELIVER, LAT_DELIVER + 1);
    $display(
        "FIGURE s_delivered to acknowledge low: %0d to %0d destination edges over %0d (target %0d or %0d)",
        lat_min[2], lat_max[2], lat_n[2], LAT_ACK_LOW, LAT_ACK_LOW + 1);
    $display(
        "FIGURE acknowledge low to s_ready: %0d to %0d source edges over %0d (target %0d or %0d)",
        lat_min[3], lat_max[3], lat_n[3], LAT_READY, LAT_READY + 1);
    begin
      int nominal[4] = '{LAT_SEND, LAT_DELIVER, LAT_ACK_LOW, LAT_READY};
      for (int i = 0; i < 4; i++)
      if (lat_n[i] < 100 || lat_min[i] < nominal[i] || lat_max[i] > nominal[i] + 1)
        fail($sformatf("timing step %0d outside the specification or too few samples", i));
    end
    if (n_dropped == 0 || n_src_reset_taken == 0 || n_src_reset_lost == 0)
      fail("a fate never produced: dropped, or taken or lost after a source reset");
    if (errors == 0) $display("PASS tb_fmon_bundle_sync seed=%0d", seed);
    else $display("FAIL tb_fmon_bundle_sync seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
