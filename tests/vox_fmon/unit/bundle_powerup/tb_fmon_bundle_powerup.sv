// Power-up test of vox_bundle_sync against doc/vox_fmon.rst, Bundle handshake
// and Integration requirements: the request/acknowledge ring powers up with
// transitions in flight (unreset synchronizers), both resets follow the
// power-up order, the ring must be drained when the source reset ends, and
// afterwards one word must be in flight at a time.

module tb_fmon_bundle_powerup;

  localparam int WIDTH = 23;
  localparam int RST_MIN = 4;
  localparam int STAGES = 2;
  localparam int RUN_DST_EDGES = 200;
  localparam int WATCHDOG_EDGES = 20_000;
  // A take frees the source, whose next word needs 2 destination edges to
  // reach m_valid: two takes are at least 2 destination edges apart.
  localparam int TAKE_GAP_MIN = 2;
  // 400 MHz source (clk_sys) and 25 MHz destination (clk_ref), as in the
  // block; the odd offset keeps their edges apart.
  localparam longint SRC_HALF = 1250;
  localparam longint DST_HALF = 20000;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst = 1'b1;
  logic dst_rst = 1'b1;
  logic s_valid = 1'b1;
  logic m_ready = 1'b1;
  logic [WIDTH-1:0] s_data = '0;
  wire s_ready;
  wire m_valid;
  wire [WIDTH-1:0] m_data;
  int errors = 0;
  int seed = 1;
  longint edges = 0;

  vox_bundle_sync #(
      .WIDTH (WIDTH),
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

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("FAIL t=%0t %s", $time, msg);
  endtask

  initial
    forever begin
      #(SRC_HALF);
      src_clk = ~src_clk;
    end
  initial begin
    #(1);
    forever begin
      #(DST_HALF);
      dst_clk = ~dst_clk;
    end
  end
  always @(posedge src_clk or posedge dst_clk) begin
    edges++;
    if (edges > WATCHDOG_EDGES) begin
      $display("FAIL watchdog: %0d edges", edges);
      $finish;
    end
  end

  // Source: a new word on every send, each sent word queued with its time.
  logic [WIDTH-1:0] sent_q[$];
  longint sent_t[$];
  longint dst_release_t = 0;
  always @(posedge src_clk) begin
    if (s_valid && s_ready && !src_rst) begin
      sent_q.push_back(s_data);
      sent_t.push_back($time);
      #1;
      s_data <= WIDTH'($urandom);
    end
  end

  // Destination: takes after both resets are released must be in order,
  // each a word still held by the source, and TAKE_GAP_MIN edges apart.
  int dst_edges_out = 0;
  int last_take = -100;
  int n_takes = 0;
  int gap_min = 1000;
  always @(posedge dst_clk) begin
    if (!dst_rst) begin
      dst_edges_out++;
      if (m_valid && m_ready) begin
        // A word sent before the destination left reset (allowing the
        // request's synchronizer) may have been discarded by it.
        while (sent_q.size() > 1 && sent_q[0] !== m_data
               && sent_t[0] < dst_release_t + 3 * 2 * DST_HALF) begin
          void'(sent_q.pop_front());
          void'(sent_t.pop_front());
        end
        if (sent_q.size() == 0) fail($sformatf("word %h taken, none sent", m_data));
        else if (sent_q[0] !== m_data)
          fail($sformatf("word %h taken, oldest sent %h", m_data, sent_q[0]));
        else begin
          void'(sent_q.pop_front());
          void'(sent_t.pop_front());
        end
        if (n_takes > 0 && dst_edges_out - last_take < gap_min) gap_min = dst_edges_out - last_take;
        last_take = dst_edges_out;
        n_takes++;
      end
    end
  end

  // The ring, in order: request, its two synchronizer flops, acknowledge,
  // its two synchronizer flops. A transition is a place where two
  // neighbours differ; an odd number is in flight while a word is pending.
  // Seeds 1 and 2: three transitions between the request and the
  // acknowledge, where the source's reset cannot absorb them before the
  // destination's first edge, the seed's parity picking the request's value.
  // Other seeds: a random ring.
  logic [5:0] ring;
  initial begin
    int n_trans;
    bit req_value;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    req_value = 1'(seed % 2);
    if (seed == 1 || seed == 2)
      ring = {req_value, !req_value, req_value, !req_value, !req_value, !req_value};
    else ring = 6'($urandom);
    n_trans = $countones(ring[5:1] ^ ring[4:0]);
    force u_dut.req_reg = ring[5];
    force u_dut.u_req_sync.sync_chain_reg = {ring[3], ring[4]};
    force u_dut.ack_reg = ring[2];
    force u_dut.u_ack_sync.sync_chain_reg = {ring[0], ring[1]};
    #(1);
    release u_dut.req_reg;
    release u_dut.u_req_sync.sync_chain_reg;
    release u_dut.ack_reg;
    release u_dut.u_ack_sync.sync_chain_reg;
    $display("INFO power-up ring %b: %0d transitions in flight", ring, n_trans);
  end

  // Power-up order: the destination reset is sampled by STAGES + 1 edges
  // before the source reset counts down its RST_MIN (>= STAGES) edges.
  initial begin
    repeat (STAGES + 1) @(posedge dst_clk);
    repeat (RST_MIN) @(posedge src_clk);
    #(1);
    src_rst = 1'b0;
  end

  // At the first source edge that samples the release, every flop of the
  // ring holds the request's value: nothing is in flight.
  logic src_released = 1'b0;
  int   drained_checked = 0;
  int   trans_at_release = -1;
  always @(posedge src_clk) begin
    if (!src_rst && !src_released) begin
      logic [5:0] ring_now;
      ring_now = {
        u_dut.req_reg,
        u_dut.u_req_sync.sync_chain_reg[0],
        u_dut.u_req_sync.sync_chain_reg[1],
        u_dut.ack_reg,
        u_dut.u_ack_sync.sync_chain_reg[0],
        u_dut.u_ack_sync.sync_chain_reg[1]
      };
      trans_at_release = $countones(ring_now[5:1] ^ ring_now[4:0]);
      if (ring_now != {6{ring_now[5]}})
        fail($sformatf("ring %b not drained when the source reset ended", ring_now));
      drained_checked++;
    end
    if (!src_rst) src_released <= 1'b1;
  end
  initial begin
    repeat (RST_MIN) @(posedge dst_clk);
    #(1);
    dst_rst = 1'b0;
    dst_release_t = $time;
    repeat (RUN_DST_EDGES) @(posedge dst_clk);
    if (n_takes == 0) fail("no word delivered");
    if (drained_checked != 1) fail("ring state at the source release not checked");
    $display("FIGURE transitions in flight when the source reset ended: %0d (target 0)",
             trans_at_release);
    $display("FIGURE destination edges between takes after power-up: at least %0d (target >= %0d)",
             gap_min, TAKE_GAP_MIN);
    if (gap_min < TAKE_GAP_MIN) fail("more than one word in flight after both resets");
    if (errors == 0) $display("PASS tb_fmon_bundle_powerup seed=%0d", seed);
    else $display("FAIL tb_fmon_bundle_powerup seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
