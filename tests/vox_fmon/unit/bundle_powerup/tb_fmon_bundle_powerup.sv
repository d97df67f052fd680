// Power-up test of vox_bundle_sync against doc/vox_common.rst, Bundle
// handshake: every flop starts from a random state (odd seeds: the source's
// code and the destination's view of it at WORD, the worst case), and the
// two sides come out of power-up in an order the seed picks: the
// destination first with the source's clock stopped, the source first with
// the destination's clock stopped, or both resets overlapping with either
// released first. Nothing may be delivered that was not sent, nothing
// twice, and words must flow once both sides have been reset.

module tb_fmon_bundle_powerup;

  localparam int WIDTH = 23;
  localparam int STAGES = 2;
  localparam int RUN_DST_EDGES = 400;
  localparam int WATCHDOG_EDGES = 40_000;
  localparam int MIN_TAKES = 20;
  // 400 MHz source (clk_sys) and 25 MHz destination (clk_ref), as in the
  // block; the odd offset keeps their edges apart.
  localparam longint SRC_HALF = 1250;
  localparam longint DST_HALF = 20000;
  localparam int ORDER_DST_FIRST = 0;
  localparam int ORDER_SRC_FIRST = 1;
  localparam int ORDER_OVERLAP = 2;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_run = 1'b0;
  logic dst_run = 1'b0;
  logic src_rst = 1'b0;
  logic dst_rst = 1'b0;
  logic s_valid = 1'b1;
  logic m_ready = 1'b1;
  logic [WIDTH-1:0] s_data = '0;
  wire s_ready;
  wire s_delivered;
  wire s_dropped;
  wire m_valid;
  wire [WIDTH-1:0] m_data;
  int errors = 0;
  int seed = 1;
  int order = 0;
  longint edges = 0;

  vox_bundle_sync #(
      .WIDTH (WIDTH),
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

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("FAIL t=%0t %s", $time, msg);
  endtask

  // Each clock runs only while its run flag is set (a clock that starts
  // later than the other).
  initial
    forever begin
      #(SRC_HALF);
      if (src_run) src_clk = ~src_clk;
    end
  initial begin
    #(1);
    forever begin
      #(DST_HALF);
      if (dst_run) dst_clk = ~dst_clk;
    end
  end
  always @(posedge src_clk or posedge dst_clk) begin
    edges++;
    if (edges > WATCHDOG_EDGES) begin
      $display("FAIL watchdog: %0d edges", edges);
      $finish;
    end
  end

  // Sends, counted from the source's first reset on (before it the source
  // sends nothing; a send is s_valid and s_ready at an edge not in reset).
  bit src_was_reset = 1'b0;
  bit dst_was_reset = 1'b0;
  int n_sends = 0;
  logic [WIDTH-1:0] last_sent;
  bit last_taken = 1'b0;
  int n_takes = 0;
  int n_delivered = 0;
  int n_dropped = 0;
  always @(posedge src_clk) begin
    if (src_rst) src_was_reset = 1'b1;
    if (s_valid && s_ready && !src_rst) begin
      if (!src_was_reset) fail("word sent before the source's first reset");
      n_sends++;
      last_sent  = s_data;
      last_taken = 1'b0;
      // A new word after each send (the source holds it until then).
      #2;
      s_data <= WIDTH'($urandom);
    end
    if (!src_rst && src_was_reset && s_delivered) begin
      if (!last_taken) fail("s_delivered for a word not taken");
      n_delivered++;
    end
    if (!src_rst && src_was_reset && s_dropped) begin
      if (last_taken) fail("s_dropped for a word taken");
      n_dropped++;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_rst) dst_was_reset = 1'b1;
    if (m_valid && dst_rst) fail("m_valid under dst_rst");
    if (m_valid && m_ready && !dst_rst) begin
      if (n_sends == 0) fail($sformatf("word %h taken, none sent", m_data));
      else if (last_taken) fail($sformatf("word %h taken twice", m_data));
      else if (m_data !== last_sent)
        fail($sformatf("word %h taken, last sent %h", m_data, last_sent));
      last_taken = 1'b1;
      n_takes++;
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

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    order = seed % 3;
    // Odd seeds: the source powers up in WORD with the destination already
    // seeing WORD, armed and echoing it; other flops random.
    if (seed % 2 == 1) begin
      force u_dut.code_reg = 2'b10;
      force u_dut.g_code_sync[0].u_code_sync.sync_chain_reg = '0;
      force u_dut.g_code_sync[1].u_code_sync.sync_chain_reg = '1;
      force u_dut.armed_reg = 1'b1;
      force u_dut.dst_ack_reg = 1'b0;
      force u_dut.held_reg = 1'b0;
      force u_dut.echo_reg = 2'b10;
      #(1);
      release u_dut.code_reg;
      release u_dut.g_code_sync[0].u_code_sync.sync_chain_reg;
      release u_dut.g_code_sync[1].u_code_sync.sync_chain_reg;
      release u_dut.armed_reg;
      release u_dut.dst_ack_reg;
      release u_dut.held_reg;
      release u_dut.echo_reg;
    end
    $display("INFO power-up order %0d, code %b seen %b armed %b", order, u_dut.code_reg,
             u_dut.code_seen, u_dut.armed_reg);
    case (order)
      ORDER_DST_FIRST: begin
        // The destination runs and is reset while the source's clock has
        // not started: its frozen code must never be taken.
        dst_run = 1'b1;
        dst_rst = 1'b1;
        repeat (int'($urandom_range(1, 6))) @(posedge dst_clk);
        #2;
        dst_rst = 1'b0;
        repeat (int'($urandom_range(20, 60))) @(posedge dst_clk);
        // Integration: a reset from the clock's first edge.
        src_rst = 1'b1;
        src_run = 1'b1;
        repeat (int'($urandom_range(1, 6))) @(posedge src_clk);
        #2;
        src_rst = 1'b0;
      end
      ORDER_SRC_FIRST: begin
        // The source is reset and runs while the destination's clock has
        // not started; a word it sends meanwhile is cancelled by the
        // destination's first reset or delivered after it.
        src_run = 1'b1;
        src_rst = 1'b1;
        repeat (int'($urandom_range(1, 6))) @(posedge src_clk);
        #2;
        src_rst = 1'b0;
        repeat (int'($urandom_range(20, 200))) @(posedge src_clk);
        dst_rst = 1'b1;
        dst_run = 1'b1;
        repeat (int'($urandom_range(1, 6))) @(posedge dst_clk);
        #2;
        dst_rst = 1'b0;
      end
      default: begin
        // Both clocks run, both resets from the start, either released
        // first.
        src_run = 1'b1;
        dst_run = 1'b1;
        src_rst = 1'b1;
        dst_rst = 1'b1;
        fork
          begin
            repeat (int'($urandom_range(1, 6))) @(posedge dst_clk);
            #2;
            dst_rst = 1'b0;
          end
          begin
            repeat (int'($urandom_range(1, 6 * 16))) @(posedge src_clk);
            #2;
            src_rst = 1'b0;
          end
        join
      end
    endcase
    repeat (RUN_DST_EDGES) @(posedge dst_clk);
    $display("INFO sends=%0d takes=%0d delivered=%0d dropped=%0d", n_sends, n_takes, n_delivered,
             n_dropped);
    $display(
        "FIGURE words taken after power-up (order %0d): %0d, none not sent or twice (target >= %0d)",
        order, n_takes, MIN_TAKES);
    if (n_takes < MIN_TAKES) fail("words do not flow after both resets");
    if (errors == 0) $display("PASS tb_fmon_bundle_powerup seed=%0d", seed);
    else $display("FAIL tb_fmon_bundle_powerup seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
