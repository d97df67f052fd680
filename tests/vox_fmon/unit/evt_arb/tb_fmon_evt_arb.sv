// Unit test of the common vox_evt_arb in vox_fmon's port mapping (N_IN 2:
// record FIFO over config) against doc/vox_fmon.rst, Events: fixed priority
// into a registered m_evt that holds while the sink is not ready; a
// scoreboard for loss, duplication, order per source and priority, rst_sys in
// operation, and the one-record-a-cycle figure with the sink always ready.

module tb_fmon_evt_arb;

  localparam int CLK_HALF = 5;
  localparam int RST_MIN = 4;
  localparam int NUM_SEGMENTS = 60;
  localparam int SEGMENT_CYCLES = 2000;
  localparam int RATE_CYCLES = 10000;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int SRC_FIFO = 0;
  localparam int SRC_CFG = 1;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic [1:0] src_valid = 2'b00;
  logic [31:0] src_data[2];
  logic m_evt_ready = 1'b0;
  wire [1:0] src_ready;
  wire m_evt_valid;
  wire [31:0] m_evt_data;

  vox_evt_arb #(
      .N_IN(2)
  ) u_dut (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid(src_valid),
      .s_ready(src_ready),
      .s_data ({src_data[SRC_CFG], src_data[SRC_FIFO]}),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (m_evt_data)
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  int errors = 0;
  int seed = 1;
  int cycles = 0;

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

  // Records carry their source in bit 31 and a per-source sequence number,
  // so order and duplication are visible in the data itself.
  int next_seq[2] = '{0, 0};
  int expect_seq[2] = '{0, 0};
  logic [31:0] in_flight[$];  // taken from a source, not yet delivered
  int valid_pct[2] = '{50, 50};
  int ready_pct = 50;
  int n_delivered = 0;
  int n_rate = 0;
  bit measuring = 1'b0;
  bit held_valid = 1'b0;
  logic [31:0] held_data;

  function automatic logic [31:0] make_rec(input int src, input int seq);
    return {1'(src), 7'h0, 24'(seq)};
  endfunction

  always @(posedge clk_sys) begin
    bit taken[2];
    if (rst_sys) begin
      // A record in the output register or taken into it is cleared by
      // rst_sys; the sources start again after the reset.
      in_flight.delete();
      held_valid = 1'b0;
    end else begin
      if (held_valid && (!m_evt_valid || m_evt_data !== held_data))
        fail($sformatf("m_evt record %08h withdrawn or changed while not taken", held_data));
      if (m_evt_valid && m_evt_ready) begin
        int src;
        int seq;
        src = int'(m_evt_data[31]);
        seq = int'(m_evt_data[23:0]);
        n_delivered++;
        if (measuring) n_rate++;
        if (in_flight.size() == 0)
          fail($sformatf("record %08h delivered but never taken", m_evt_data));
        else begin
          if (m_evt_data !== in_flight[0])
            fail($sformatf("record %08h, expected %08h", m_evt_data, in_flight[0]));
          void'(in_flight.pop_front());
        end
        if (seq < expect_seq[src])
          fail($sformatf("record %08h duplicated or out of order", m_evt_data));
        expect_seq[src] = seq + 1;
      end
      held_valid = m_evt_valid && !m_evt_ready;
      held_data  = m_evt_data;
      for (int s = 0; s < 2; s++) taken[s] = src_valid[s] && src_ready[s];
      if (taken[SRC_FIFO] && taken[SRC_CFG]) fail("both sources taken in one cycle");
      // Fixed priority: cfg_ctrl is taken only while the FIFO offers nothing.
      if (taken[SRC_CFG] && src_valid[SRC_FIFO])
        fail("cfg_ctrl record taken over a waiting FIFO record");
      // A record is taken only when the output register is free or being
      // emptied, and nothing is lost: every taken record enters the queue.
      if ((taken[SRC_FIFO] || taken[SRC_CFG]) && m_evt_valid && !m_evt_ready)
        fail("record taken while the output register holds one");
      for (int s = 0; s < 2; s++) begin
        if (taken[s]) begin
          in_flight.push_back(src_data[s]);
          next_seq[s]++;
        end
      end
    end
    #1;
    for (int s = 0; s < 2; s++) begin
      if (rst_sys || !src_valid[s] || taken[s]) begin
        src_valid[s] <= !rst_sys && ($urandom_range(1, 100) <= valid_pct[s]);
        src_data[s]  <= make_rec(s, next_seq[s]);
      end
    end
    m_evt_ready <= ($urandom_range(1, 100) <= ready_pct);
  end

  task automatic pulse_reset(input int n);
    @(posedge clk_sys);
    #2;
    rst_sys = 1'b1;
    repeat (n) @(posedge clk_sys);
    #2;
    rst_sys = 1'b0;
  endtask

  initial begin
    real rate;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int s = 0; s < 2; s++) src_data[s] = make_rec(s, 0);
    repeat (RST_MIN + 2) @(posedge clk_sys);
    #2;
    rst_sys = 1'b0;
    // Random traffic, sink patterns and resets in operation.
    for (int seg = 0; seg < NUM_SEGMENTS; seg++) begin
      valid_pct[SRC_FIFO] = int'($urandom_range(0, 100));
      valid_pct[SRC_CFG] = int'($urandom_range(0, 100));
      ready_pct = (seg % 4 == 0) ? 100 : int'($urandom_range(0, 100));
      repeat (SEGMENT_CYCLES) @(posedge clk_sys);
      if (seg % 7 == 3) pulse_reset(int'($urandom_range(RST_MIN, 12)));
    end
    // Throughput: both sources always valid, the sink always ready.
    valid_pct[SRC_FIFO] = 100;
    valid_pct[SRC_CFG] = 100;
    ready_pct = 100;
    repeat (20) @(posedge clk_sys);
    measuring = 1'b1;
    repeat (RATE_CYCLES) @(posedge clk_sys);
    measuring = 1'b0;
    rate = real'(n_rate) / real'(RATE_CYCLES);
    // Drain.
    valid_pct[SRC_FIFO] = 0;
    valid_pct[SRC_CFG] = 0;
    repeat (20) @(posedge clk_sys);
    if (in_flight.size() != 0) fail($sformatf("%0d records never delivered", in_flight.size()));
    $display("INFO delivered=%0d", n_delivered);
    $display("FIGURE event records a cycle, sink always ready: %.3f (target 1)", rate);
    if (rate < 1.0) fail("fewer than one record a cycle with the sink always ready");
    if (errors == 0) $display("PASS tb_fmon_evt_arb seed=%0d", seed);
    else $display("FAIL tb_fmon_evt_arb seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
