// Unit test of vox_scan_evt_fifo (default) or of vox_async_fifo alone at
// another WIDTH and ADDR_WIDTH, against the specification's Event FIFO,
// Clock-domain crossings and Resets sections: tck and clk_sys run as
// independent clocks (tck from 10 times faster than clk_sys to 1000 times
// slower, random phase, jitter and pauses), a scoreboard checks order, loss
// and invention, full/empty timing is bounded by the pointer synchronizers,
// wr_full reads 1 while the write side is in reset, so that a producer that
// looks only at wr_full never loses a write silently, and each record read
// from vox_scan_evt_fifo is the one built from its word.

// Random delays are computed at run time and are never zero.
/* verilator lint_off ZERODLY */
module tb_evt_fifo #(
    // 1: vox_scan_evt_fifo (22-bit word in, 32-bit record out, 4 entries);
    // 0: vox_async_fifo with the WIDTH and ADDR_WIDTH below.
    parameter bit SCAN_FIFO = 1'b1,
    parameter int WIDTH = 22,
    parameter int ADDR_WIDTH = 2
);

  localparam int FIFO_DEPTH = 1 << ADDR_WIDTH;  // the event FIFO: 4 entries
  localparam int RD_WIDTH = SCAN_FIFO ? 32 : WIDTH;
  // Event FIFO word and record, typed from the specification: word [21] kind
  // (0 UPDATE_IR, 1 TAP_RESET), [20] lost, [19:0] value; record [31:28] type
  // (1 UPDATE_IR, 2 TAP_RESET), [27] lost, [26:20] tag (0), [19:0] value.
  localparam int WORD_KIND_BIT = 21;
  localparam int WORD_LOST_BIT = 20;
  localparam logic [3:0] TYPE_UPDATE_IR = 4'd1;
  localparam logic [3:0] TYPE_TAP_RESET = 4'd2;
  // Directed word shapes for vox_scan_evt_fifo: per kind and lost, value 0,
  // all ones, two alternating patterns, a walking one and random values.
  localparam int SHAPE_RANDOM_VALUES = 4;
  localparam int CLK_HALF = 1250;  // 400 MHz clk_sys; all clk_sys edges at even times
  localparam int CLK_JITTER = 40;  // +-2*CLK_JITTER time units per half period
  localparam int CLK_HALF_MAX = CLK_HALF + 2 * CLK_JITTER;
  // f_tck <= f_clk_sys / 4: a tck half period is at least two clk_sys periods.
  localparam int TCK_HALF_MIN = 4 * CLK_HALF_MAX;
  localparam int RATIO_MAX = 1000;
  // Outside the integration ratio the FIFO must still be correct: segments
  // with tck up to 10 times faster than clk_sys, and between 1 and 4 times
  // slower. Ratio is the tck period in clk_sys periods.
  localparam real RATIO_FAST_MIN = 0.1;
  localparam real RATIO_SUPPORTED_MIN = 4.0;
  localparam int TCK_HALF_FLOOR = 62;
  localparam int SEGMENT_FAST = 0;
  localparam int SEGMENT_BETWEEN = 1;
  localparam int SEGMENT_SUPPORTED = 2;
  // Pointer synchronizers are two flops; one more edge is allowed for a
  // registered full or valid flag.
  localparam int SYNC_EDGES = 3;
  // The write-side reset releases within this many tck edges of rst_sys.
  localparam int WR_RST_RELEASE_EDGES = 4;
  localparam int NUM_SEGMENTS = 36;
  localparam int WATCHDOG_CLK_EDGES = 4000000;
  localparam int MAX_FAIL_LINES = 40;

  logic clk_sys = 1'b0;
  logic tck = 1'b0;
  logic rst_sys = 1'b1;  // asserted at power-up, as the integration rules require
  logic force_write = 1'b0;
  // Directed code drives the directed_* values; random segments drive the
  // random_* values from the clock processes.
  bit directed_mode = 1;
  logic directed_want = 1'b0;
  logic [WIDTH-1:0] directed_data = '0;
  logic directed_ready = 1'b0;
  logic random_want = 1'b0;
  logic [WIDTH-1:0] random_data = '0;
  logic random_ready = 1'b0;
  wire want_write = directed_mode ? directed_want : random_want;
  wire [WIDTH-1:0] wr_data = directed_mode ? directed_data : random_data;
  wire m_rd_ready = directed_mode ? directed_ready : random_ready;

  wire wr_rst;
  wire wr_full;
  wire m_rd_valid;
  wire [RD_WIDTH-1:0] m_rd_data;
  // The producer looks only at wr_full (doc/vox_common.rst): wr_full reads 1
  // while the write side is in reset, so a write there is refused like one
  // into a full FIFO. The scoreboard below counts a write as accepted only
  // with wr_full and wr_rst low, and fails a write the producer thinks taken
  // while wr_rst is high.
  wire s_wr_valid = (want_write && !wr_full) || force_write;

  generate
    if (SCAN_FIFO) begin : g_scan_fifo
      vox_scan_evt_fifo u_dut (
          .tck       (tck),
          .clk_sys   (clk_sys),
          .rst_sys   (rst_sys),
          .wr_rst    (wr_rst),
          .s_wr_valid(s_wr_valid),
          .s_wr_data (wr_data),
          .wr_full   (wr_full),
          .m_rd_valid(m_rd_valid),
          .m_rd_ready(m_rd_ready),
          .m_rd_data (m_rd_data)
      );
    end else begin : g_async_fifo
      vox_async_fifo #(
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_dut (
          .wr_clk    (tck),
          .rd_clk    (clk_sys),
          .rd_rst    (rst_sys),
          .wr_rst    (wr_rst),
          .s_wr_valid(s_wr_valid),
          .s_wr_data (wr_data),
          .wr_full   (wr_full),
          .m_rd_valid(m_rd_valid),
          .m_rd_ready(m_rd_ready),
          .m_rd_data (m_rd_data)
      );
    end
  endgenerate

  int errors = 0;
  int seed = 0;
  int clk_edges = 0;
  int tck_edges = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $time, msg);
  endtask

  // ---------------------------------------------------------------- clocks
  int tck_half_nominal = TCK_HALF_MIN;
  int tck_half_min = TCK_HALF_MIN;
  int tck_jitter_pct = 0;
  int tck_pause = 0;

  function automatic int even(input int value);
    return value - (value % 2);
  endfunction

  initial begin
    forever begin
      #(CLK_HALF + 2 * $urandom_range(2 * CLK_JITTER) - 2 * CLK_JITTER);
      clk_sys = ~clk_sys;
    end
  end

  // tck edges fall on odd times, so they never coincide with a clk_sys edge.
  initial begin
    int half;
    #(1 + 2 * $urandom_range(CLK_HALF));
    forever begin
      half = tck_half_nominal + (tck_half_nominal * tck_jitter_pct / 100) * $urandom_range(200) /
          100 - (tck_half_nominal * tck_jitter_pct / 100);
      if (half < tck_half_min) half = tck_half_min;
      #(even(half));
      tck = ~tck;
      if (tck_pause > 0) begin
        #(even(tck_pause));
        tck_pause = 0;
      end
    end
  end

  // ------------------------------------------------------------ scoreboard
  // The record vox_scan_evt_fifo must build from a word, from the
  // specification's Events table; vox_async_fifo returns the word itself.
  // The word is widened first, so that the field selects stay in range for
  // a narrow vox_async_fifo, where the function is never used on a record.
  function automatic logic [RD_WIDTH-1:0] expected_read(input logic [WIDTH-1:0] word);
    logic [21:0] tck_word;
    logic [31:0] record;
    if (!SCAN_FIFO) return RD_WIDTH'(word);
    tck_word = 22'(word);
    record = {
      tck_word[WORD_KIND_BIT] ? TYPE_TAP_RESET : TYPE_UPDATE_IR,
      tck_word[WORD_LOST_BIT],
      7'd0,
      tck_word[19:0]
    };
    return RD_WIDTH'(record);
  endfunction

  // Word shape index: 2 * kind + lost.
  function automatic int word_shape(input logic [WIDTH-1:0] word);
    logic [21:0] tck_word;
    tck_word = 22'(word);
    return 2 * int'(tck_word[WORD_KIND_BIT]) + int'(tck_word[WORD_LOST_BIT]);
  endfunction

  // Whatever was written, only the two TCK-side types with tag 0 come out.
  int n_bad_type = 0;
  // Records read per word shape: index 2 * kind + lost.
  int n_shape[4];

  task automatic check_record_type(input logic [RD_WIDTH-1:0] record);
    logic [31:0] rec32;
    rec32 = 32'(record);
    if ((rec32[31:28] != TYPE_UPDATE_IR && rec32[31:28] != TYPE_TAP_RESET) ||
        rec32[26:20] != 7'd0) begin
      n_bad_type++;
      fail($sformatf("record %08h is not an UPDATE_IR or TAP_RESET record with tag 0", rec32));
    end
  endtask

  logic [WIDTH-1:0] expected_q[$];
  int writes = 0;  // accepted writes since the last reset
  int reads = 0;  // completed reads since the last reset
  int reads_at_tck[SYNC_EDGES+1];
  int writes_at_clk[SYNC_EDGES+1];
  int n_writes_total = 0;
  int n_reads_total = 0;
  int n_full_seen = 0;
  int n_full_attempts = 0;
  int n_resets = 0;
  int n_resets_nonempty = 0;
  int segment_class = SEGMENT_SUPPORTED;
  int n_class_segments[3];
  int n_class_full[3];
  int n_class_reads[3];
  int n_class_resets[3];
  bit started = 0;
  bit powerup_reset = 1;
  int n_powerup_wr_rst_late = 0;
  // Writes wanted at a tck edge with the write side in reset (refused).
  int n_rst_refused = 0;
  int n_rst_refused_directed = 0;
  bit directed_rst_window = 0;
  bit prev_stall = 0;
  logic [RD_WIDTH-1:0] prev_data = '0;
  bit prev_clk_rst = 0;
  bit wr_rst_expect_release = 0;
  int tck_edges_since_release = 0;
  time last_tck_rise = 0;

  // Write side: sampled on the tck rising edge.
  always @(posedge tck) begin : write_side
    bit accepted;
    tck_edges++;
    last_tck_rise = $time;
    for (int idx = SYNC_EDGES; idx > 0; idx--) reads_at_tck[idx] = reads_at_tck[idx-1];
    reads_at_tck[0] = reads;
    if (started) begin
      if (wr_rst_expect_release) begin
        tck_edges_since_release++;
        if (wr_rst && tck_edges_since_release > WR_RST_RELEASE_EDGES)
          fail($sformatf(
               "wr_rst still asserted %0d tck edges after rst_sys released", tck_edges_since_release
               ));
        if (!wr_rst) wr_rst_expect_release = 0;
      end
      if (wr_rst) begin
        if (!wr_full) fail("wr_full = 0 at a tck edge while the write side is in reset");
        if (want_write) begin
          n_rst_refused++;
          if (directed_rst_window) n_rst_refused_directed++;
        end
        if (s_wr_valid && !wr_full && !force_write)
          fail("a write went in while the write side is in reset: lost without a word");
      end
      if (!wr_rst) begin
        if (writes - reads == FIFO_DEPTH && !wr_full)
          fail($sformatf("wr_full = 0 with %0d unread entries", FIFO_DEPTH));
        if (wr_full && writes - reads_at_tck[SYNC_EDGES] < FIFO_DEPTH)
          fail($sformatf(
               "wr_full = 1 with %0d unread entries %0d tck edges ago",
               writes - reads_at_tck[SYNC_EDGES],
               SYNC_EDGES
               ));
        if (wr_full) begin
          n_full_seen++;
          n_class_full[segment_class]++;
        end
        if (force_write && wr_full) n_full_attempts++;
      end
      accepted = s_wr_valid && !wr_full && !wr_rst;
      if (accepted) begin
        expected_q.push_back(wr_data);
        writes++;
        n_writes_total++;
        if (writes - reads > FIFO_DEPTH)
          fail($sformatf("write accepted with %0d unread entries (overflow)", writes - reads - 1));
      end
    end
  end

  // The write-side reset releases only on a tck rising edge, and only after
  // the read side saw rst_sys released.
  always @(negedge wr_rst) begin
    if (started) begin
      if ($time != last_tck_rise) fail("wr_rst released away from a tck rising edge");
      if (prev_clk_rst) fail("wr_rst released while rst_sys still held");
    end
  end

  // Read side: sampled on the clk_sys rising edge.
  always @(posedge clk_sys) begin : read_side
    clk_edges++;
    if (clk_edges > WATCHDOG_CLK_EDGES)
      $fatal(1, "FAIL watchdog: %0d clk_sys cycles without finishing", clk_edges);
    for (int idx = SYNC_EDGES; idx > 0; idx--) writes_at_clk[idx] = writes_at_clk[idx-1];
    writes_at_clk[0] = writes;
    if (started && wr_rst && !wr_full)
      fail("wr_full = 0 at a clk_sys edge while the write side is in reset");
    if (rst_sys) begin
      // From random initial state the registered rst_sys can power up at 1;
      // a two-state simulator then sees no rising edge on it, and the
      // write-side reset synchronizer sets only at the first write-clock
      // edge (in hardware its asynchronous set is level-sensitive). The
      // power-up reset is therefore checked from its first tck rising edge
      // on; every later reset from its first clk_sys edge.
      if (prev_clk_rst && !wr_rst) begin
        if (powerup_reset && tck_edges == 0) n_powerup_wr_rst_late++;
        else fail("wr_rst not asserted one clk_sys cycle into rst_sys");
      end
      if (!prev_clk_rst && started) begin
        n_resets++;
        n_class_resets[segment_class]++;
        if (expected_q.size() != 0) n_resets_nonempty++;
      end
      expected_q.delete();
      writes = 0;
      reads  = 0;
      for (int idx = 0; idx <= SYNC_EDGES; idx++) begin
        writes_at_clk[idx] = 0;
        reads_at_tck[idx]  = 0;
      end
      prev_stall = 0;
      started = 1;
    end else if (started) begin
      if (prev_clk_rst) begin
        powerup_reset = 0;
        if (!wr_rst) fail("wr_rst not asserted at the end of rst_sys");
        wr_rst_expect_release   = 1;
        tck_edges_since_release = 0;
      end
      if (prev_stall) begin
        if (!m_rd_valid) fail("m_rd_valid dropped before m_rd_ready");
        else if (m_rd_data !== prev_data)
          fail($sformatf("m_rd_data changed while stalled: %h -> %h", prev_data, m_rd_data));
      end
      if (m_rd_valid) begin
        if (expected_q.size() == 0) begin
          fail($sformatf("m_rd_valid with nothing written (data %h)", m_rd_data));
        end else begin
          if (m_rd_data !== expected_read(expected_q[0]))
            fail($sformatf(
                 "read data %h expected %h, built from word %h (entry %0d since reset)",
                 m_rd_data,
                 expected_read(
                     expected_q[0]
                 ),
                 expected_q[0],
                 reads
                 ));
          if (SCAN_FIFO) check_record_type(m_rd_data);
          if (m_rd_ready) begin
            if (SCAN_FIFO) n_shape[word_shape(expected_q[0])]++;
            void'(expected_q.pop_front());
            reads++;
            n_reads_total++;
            n_class_reads[segment_class]++;
          end
        end
      end else if (reads < writes_at_clk[SYNC_EDGES]) begin
        fail($sformatf(
             "m_rd_valid = 0 with %0d entries written %0d clk_sys edges ago",
             writes_at_clk[SYNC_EDGES] - reads,
             SYNC_EDGES
             ));
      end
      prev_stall = m_rd_valid && !m_rd_ready;
      prev_data  = m_rd_data;
    end
    prev_clk_rst = rst_sys;
  end

  // ------------------------------------------------------------- stimulus
  int write_pct = 0;
  int read_pct = 0;

  always @(posedge tck) begin
    random_want <= ($urandom_range(99) < write_pct);
    random_data <= WIDTH'($urandom);
  end

  always @(posedge clk_sys) begin
    random_ready <= ($urandom_range(99) < read_pct);
  end

  task automatic clk_cycles(input int count);
    repeat (count) @(posedge clk_sys);
  endtask

  task automatic tck_cycles(input int count);
    repeat (count) @(posedge tck);
  endtask

  task automatic pulse_rst_sys(input int cycles);
    @(posedge clk_sys);
    rst_sys <= 1'b1;
    repeat (cycles) @(posedge clk_sys);
    rst_sys <= 1'b0;
  endtask

  // One directed write on the next tck rising edge.
  task automatic directed_write(input logic [WIDTH-1:0] data);
    @(negedge tck);
    directed_want = 1'b1;
    directed_data = data;
    @(negedge tck);
    directed_want = 1'b0;
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((expected_q.size() != 0 || m_rd_valid || wr_full) && guard < 200000) begin
      @(posedge clk_sys);
      guard++;
    end
    if (guard >= 200000) fail("FIFO did not drain");
    tck_cycles(SYNC_EDGES + 2);
    clk_cycles(SYNC_EDGES + 2);
  endtask

  task automatic directed_cases();
    // Fill with reads stopped: not full at 1 to 3 entries, full at 4.
    directed_ready = 1'b0;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      directed_write(WIDTH'(32'hA5A5_0000 + 32'(entry)));
      if (entry < FIFO_DEPTH - 1) begin
        tck_cycles(SYNC_EDGES + 1);
        if (wr_full) fail($sformatf("wr_full after %0d unread writes", entry + 1));
      end else if (!wr_full) begin
        fail($sformatf("wr_full = 0 after %0d unread writes", FIFO_DEPTH));
      end
    end
    // A write while full is ignored. The write breaks the producer rule
    // that the bound checker asserts (a_no_write_when_full), so assertions
    // are off for exactly this one tck cycle; $assertoff without arguments
    // turns off every assertion, the bound checkers' included.
    @(negedge tck);
    $assertoff;
    force_write   = 1'b1;
    directed_data = WIDTH'(32'hDEAD_BEEF);
    @(negedge tck);
    force_write = 1'b0;
    $asserton;
    tck_cycles(20);
    if (!wr_full) fail("wr_full dropped without a read");
    if (!m_rd_valid) fail("m_rd_valid = 0 with a full FIFO");
    // Drain one at a time, then the rest back to back.
    @(posedge clk_sys);
    directed_ready <= 1'b1;
    @(posedge clk_sys);
    directed_ready <= 1'b0;
    tck_cycles(SYNC_EDGES + 1);
    if (wr_full) fail("wr_full still 1 after a read has crossed");
    @(posedge clk_sys);
    directed_ready <= 1'b1;
    wait_drained();
    // Empty: nothing is offered with the sink ready.
    clk_cycles(50);
    if (m_rd_valid) fail("m_rd_valid on an empty FIFO");

    // Reset while full: contents are discarded, both sides restart empty.
    directed_ready = 1'b0;
    for (int entry = 0; entry < FIFO_DEPTH; entry++)
      directed_write(WIDTH'(32'h5A5A_0000 + 32'(entry)));
    clk_cycles(10);
    pulse_rst_sys(4);
    @(negedge wr_rst);
    tck_cycles(2);
    if (wr_full) fail("wr_full after reset");
    directed_ready = 1'b1;
    clk_cycles(20);
    directed_write(WIDTH'(32'h0BAD_F00D));
    directed_write('1);
    directed_write('0);
    wait_drained();

    // Reset while tck is stopped: the write side asserts at once and
    // releases when tck resumes. A producer that wants to write at every
    // edge meanwhile sees wr_full high at the first edges (refused, so it
    // knows) and its writes go in once the write side is out of reset.
    directed_write(WIDTH'(32'h1234_5678));
    @(negedge tck);
    tck_pause = 200 * 2 * CLK_HALF;
    clk_cycles(5);
    pulse_rst_sys(6);
    clk_cycles(5);
    if (!wr_rst) fail("wr_rst released with tck stopped");
    if (!wr_full) fail("wr_full = 0 with tck stopped and the write side in reset");
    directed_rst_window = 1;
    directed_want = 1'b1;
    directed_data = WIDTH'(32'h00C0_FFEE);
    wait (tck_pause == 0);
    @(negedge wr_rst);
    @(negedge tck);
    directed_want = 1'b0;
    directed_rst_window = 0;
    if (n_rst_refused_directed == 0)
      fail("no write was attempted while the write side was in reset");
    tck_cycles(2);
    directed_write(WIDTH'(32'h8765_4321));
    wait_drained();
  endtask

  // Word shapes, read back with the sink always ready: for vox_scan_evt_fifo
  // every kind and lost with value 0, all ones, 0x55555, 0xAAAAA, a walking
  // one and random values; for vox_async_fifo all zeros, all ones, a walking
  // one and a walking zero across WIDTH.
  task automatic directed_shapes();
    logic [19:0] values[$];
    directed_ready = 1'b1;
    if (SCAN_FIFO) begin
      values.push_back(20'h0_0000);
      values.push_back(20'hF_FFFF);
      values.push_back(20'h5_5555);
      values.push_back(20'hA_AAAA);
      for (int bit_index = 0; bit_index < 20; bit_index++) values.push_back(20'd1 << bit_index);
      for (int kind = 0; kind < 2; kind++) begin
        for (int lost = 0; lost < 2; lost++) begin
          for (int idx = 0; idx < values.size(); idx++)
          directed_write(WIDTH'({kind[0], lost[0], values[idx]}));
          for (int idx = 0; idx < SHAPE_RANDOM_VALUES; idx++)
          directed_write(WIDTH'({kind[0], lost[0], 20'($urandom)}));
        end
      end
    end else begin
      directed_write('0);
      directed_write('1);
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        directed_write(WIDTH'(1) << bit_index);
        directed_write(~(WIDTH'(1) << bit_index));
      end
    end
    wait_drained();
  endtask

  function automatic string dut_name();
    if (SCAN_FIFO) return "vox_scan_evt_fifo";
    return $sformatf("vox_async_fifo WIDTH=%0d ADDR_WIDTH=%0d", WIDTH, ADDR_WIDTH);
  endfunction

  function automatic string class_name(input int segment_kind);
    case (segment_kind)
      SEGMENT_FAST: return "tck faster than clk_sys";
      SEGMENT_BETWEEN: return "tck 1 to 4 times slower";
      default: return "supported ratio";
    endcase
  endfunction

  // Log-uniform ratio within the segment's class.
  function automatic real log_uniform(input real low, input real high);
    return low * (high / low) ** ($urandom_range(1000) / 1000.0);
  endfunction

  task automatic random_segment(input int index);
    real ratio;
    int  segment_tck_edges;
    int  reset_at;
    int  edges_cap;
    case (index % 5)
      0: segment_class = SEGMENT_FAST;
      1: segment_class = SEGMENT_BETWEEN;
      default: segment_class = SEGMENT_SUPPORTED;
    endcase
    n_class_segments[segment_class]++;
    case (segment_class)
      SEGMENT_FAST: ratio = log_uniform(RATIO_FAST_MIN, 1.0);
      SEGMENT_BETWEEN: ratio = log_uniform(1.0, RATIO_SUPPORTED_MIN);
      default: ratio = log_uniform(RATIO_SUPPORTED_MIN, real'(RATIO_MAX));
    endcase
    tck_half_min = (segment_class == SEGMENT_SUPPORTED) ? TCK_HALF_MIN : TCK_HALF_FLOOR;
    tck_half_nominal = int'(ratio * CLK_HALF);
    tck_jitter_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(30);
    case ($urandom_range(
        4
    ))
      0: write_pct = 100;
      1: write_pct = 5;
      default: write_pct = $urandom_range(100);
    endcase
    case ($urandom_range(
        5
    ))
      0: read_pct = 0;
      1: read_pct = 100;
      2: read_pct = 3;
      default: read_pct = $urandom_range(100);
    endcase
    // Cap each segment at about 60,000 clk_sys cycles; fast tck segments run
    // more edges so that they span a few hundred clk_sys cycles.
    edges_cap = (segment_class == SEGMENT_FAST) ? 4000 : 400;
    segment_tck_edges = int'(30000.0 / ratio);
    if (segment_tck_edges < 30) segment_tck_edges = 30;
    if (segment_tck_edges > edges_cap) segment_tck_edges = edges_cap;
    // The first segment of each class always has a rst_sys in operation.
    reset_at = (index < 5 || $urandom_range(3) == 0) ? $urandom_range(segment_tck_edges - 1) : -1;
    $display("segment %0d (%s): ratio %0.2f jitter %0d%% write %0d%% read %0d%% tck edges %0d%s",
             index, class_name(segment_class), ratio, tck_jitter_pct, write_pct, read_pct,
             segment_tck_edges, reset_at >= 0 ? " with rst_sys" : "");
    for (int edge_index = 0; edge_index < segment_tck_edges; edge_index++) begin
      @(posedge tck);
      if (edge_index == reset_at) begin
        // rst_sys at a random clk_sys phase of this tck cycle.
        clk_cycles($urandom_range(int'(ratio)));
        pulse_rst_sys(4 + $urandom_range(8));
      end
      if ($urandom_range(199) == 0) tck_pause = even($urandom_range(4000) * CLK_HALF);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_evt_fifo %s seed=%0d", dut_name(), seed);
    if (SCAN_FIFO && (WIDTH != 22 || ADDR_WIDTH != 2))
      $fatal(1, "FAIL testbench: vox_scan_evt_fifo has WIDTH 22 and ADDR_WIDTH 2");
    for (int idx = 0; idx <= SYNC_EDGES; idx++) begin
      reads_at_tck[idx]  = 0;
      writes_at_clk[idx] = 0;
    end
    for (int shape = 0; shape < 4; shape++) n_shape[shape] = 0;
    for (int kind = 0; kind < 3; kind++) begin
      n_class_segments[kind] = 0;
      n_class_full[kind] = 0;
      n_class_reads[kind] = 0;
      n_class_resets[kind] = 0;
    end
    // Power-up reset from random state; the write side leaves reset on tck.
    clk_cycles(8);
    rst_sys <= 1'b0;
    @(negedge wr_rst);
    tck_cycles(2);
    directed_cases();
    directed_shapes();
    directed_mode = 0;
    for (int index = 0; index < NUM_SEGMENTS; index++) random_segment(index);
    segment_class = SEGMENT_SUPPORTED;
    tck_half_min = TCK_HALF_MIN;
    tck_half_nominal = TCK_HALF_MIN;
    directed_want = 1'b0;
    directed_ready = 1'b1;
    directed_mode = 1;
    directed_ready = 1'b1;
    wait_drained();
    if (m_rd_valid || wr_full) fail("FIFO not empty at the end");

    $display("COVER writes=%0d reads=%0d full_edges=%0d writes_while_full=%0d resets=%0d",
             n_writes_total, n_reads_total, n_full_seen, n_full_attempts, n_resets);
    $display("NOTE power-up: clk_sys edges before the first tck edge with wr_rst not yet set=%0d",
             n_powerup_wr_rst_late);
    for (int kind = 0; kind < 3; kind++) begin
      $display("COVER %s: segments=%0d full_edges=%0d reads=%0d resets=%0d", class_name(kind),
               n_class_segments[kind], n_class_full[kind], n_class_reads[kind],
               n_class_resets[kind]);
      if (n_class_segments[kind] == 0 || n_class_full[kind] == 0 || n_class_reads[kind] == 0 ||
          n_class_resets[kind] == 0)
        fail($sformatf("%s: not every situation reached", class_name(kind)));
    end
    $display("COVER writes refused while the write side was in reset=%0d (directed %0d)",
             n_rst_refused, n_rst_refused_directed);
    if (n_writes_total < 2000 || n_full_seen < 100 || n_full_attempts != 1 || n_resets < 5 ||
        n_resets_nonempty < 1 || n_rst_refused < 10)
      fail("stimulus did not reach every situation often enough");
    if (SCAN_FIFO) begin
      $display(
          "COVER records read: UPDATE_IR=%0d UPDATE_IR lost=%0d TAP_RESET=%0d TAP_RESET lost=%0d",
          n_shape[0], n_shape[1], n_shape[2], n_shape[3]);
      $display("NOTE records of another type or with a nonzero tag=%0d", n_bad_type);
      for (int shape = 0; shape < 4; shape++)
      if (n_shape[shape] < 100)
        fail(
            $sformatf(
            "word shape kind=%0d lost=%0d read only %0d times", shape / 2, shape % 2, n_shape[shape]
            ));
    end
    if (errors == 0) begin
      $display("PASS tb_evt_fifo %s seed=%0d clk_sys=%0d tck=%0d", dut_name(), seed, clk_edges,
               tck_edges);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_evt_fifo %s seed=%0d: %0d errors", dut_name(), seed, errors);
    end
  end

endmodule
