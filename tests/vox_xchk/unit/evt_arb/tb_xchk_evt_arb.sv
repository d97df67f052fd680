// Unit test of the common vox_evt_arb in vox_xchk's port mapping (N_IN 3:
// bucket > selftest > cfg) against the specification's record path: a cycle
// model of the registered output with that fixed priority, a per-source order
// scoreboard (no loss, no duplicate), random sources and sink, rst_sys in
// operation, and the one-record-a-cycle figure with the sink always ready.

module tb_xchk_evt_arb;

  `include "vox_xchk_defs.vh"

  localparam int NUM_SRC = 3;
  localparam int SRC_BUCKET = 0;
  localparam int SRC_SELFTEST = 1;
  localparam int SRC_CFG = 2;
  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int RUN_CYCLES = 60000;
  localparam int SEGMENT_CYCLES = 500;
  localparam int RATE_WINDOW = 5000;
  localparam real RATE_TARGET = 1.0;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_FAIL_LINES = 40;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic [NUM_SRC-1:0] src_valid = '0;
  logic [31:0] src_data[NUM_SRC];
  wire [NUM_SRC-1:0] src_ready;
  logic m_evt_ready = 1'b0;
  wire m_evt_valid;
  wire [31:0] m_evt_data;

  vox_evt_arb #(
      .N_IN(NUM_SRC)
  ) u_dut (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid(src_valid),
      .s_ready(src_ready),
      .s_data ({src_data[SRC_CFG], src_data[SRC_SELFTEST], src_data[SRC_BUCKET]}),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (m_evt_data)
  );

  int errors = 0;
  int cycles = 0;
  bit reset_seen = 1'b0;
  bit m_valid;
  logic [31:0] m_data;
  int serial[NUM_SRC];
  int n_taken[NUM_SRC];
  int n_out = 0;
  int n_stall_holds = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL cycle=%0d %s", cycles, msg);
  endtask

  // A record of a source's own types, numbered so that order, loss and
  // duplication show in the value field.
  function automatic logic [31:0] new_record(input int src);
    logic [3:0] rtype;
    case (src)
      SRC_BUCKET: rtype = $urandom_range(1) ? EVT_MISMATCH : EVT_FAULT;
      SRC_SELFTEST: rtype = $urandom_range(1) ? EVT_SELFTEST_PASS : EVT_SELFTEST_FAIL;
      default: rtype = 4'($urandom_range(EVT_READBACK, EVT_COMMIT));
    endcase
    serial[src]++;
    return {rtype, 1'($urandom_range(1)), 7'($urandom), 20'(serial[src])};
  endfunction

  // The model's take decision for the present inputs.
  function automatic int model_take();
    if (m_valid && !m_evt_ready) return -1;
    for (int s = 0; s < NUM_SRC; s++) if (src_valid[s]) return s;
    return -1;
  endfunction

  int expect_serial[NUM_SRC];

  // Per-source order on m_evt, at each handshake: each source's numbers
  // leave in order, none twice, none skipped (rst_sys empties every slot and
  // restarts the check).
  task automatic scoreboard();
    int s;
    if (rst_sys) begin
      for (int i = 0; i < NUM_SRC; i++) expect_serial[i] = -1;
    end else if (reset_seen && m_evt_valid && m_evt_ready) begin
      case (m_evt_data[EVT_TYPE_MSB:EVT_TYPE_LSB])
        EVT_MISMATCH, EVT_FAULT: s = SRC_BUCKET;
        EVT_SELFTEST_PASS, EVT_SELFTEST_FAIL: s = SRC_SELFTEST;
        default: s = SRC_CFG;
      endcase
      if (expect_serial[s] >= 0 && int'(m_evt_data[19:0]) != expect_serial[s] + 1)
        fail($sformatf("source %0d: record %0d after %0d", s, m_evt_data[19:0], expect_serial[s]));
      expect_serial[s] = int'(m_evt_data[19:0]);
    end
  endtask
  task automatic tick();
    int take;
    #(SETTLE);
    take = model_take();
    scoreboard();
    if (reset_seen && !rst_sys)
      for (int s = 0; s < NUM_SRC; s++)
        if (src_valid[s] && (src_ready[s] !== (take == s)))
          fail($sformatf("source %0d ready=%b, model take=%0d", s, src_ready[s], take));
    if (rst_sys) begin
      m_valid = 1'b0;
      reset_seen = 1'b1;
    end else begin
      if (m_valid && m_evt_ready) n_out++;
      if (m_valid && !m_evt_ready) n_stall_holds++;
      if (take >= 0) begin
        m_valid = 1'b1;
        m_data  = src_data[take];
        n_taken[take]++;
      end else if (m_evt_ready) m_valid = 1'b0;
    end
    clk_sys = 1'b1;
    #1;
    if (reset_seen) begin
      if (m_evt_valid !== m_valid)
        fail($sformatf("m_evt_valid=%b, model %b", m_evt_valid, m_valid));
      else if (m_valid && m_evt_data !== m_data)
        fail($sformatf("m_evt_data=%h, model %h", m_evt_data, m_data));
    end
    // Sources: a handed-over record is replaced or withdrawn; rst_sys
    // empties them as it empties the real slots.
    for (int s = 0; s < NUM_SRC; s++) begin
      if (rst_sys) src_valid[s] = 1'b0;
      else if (take == s) src_valid[s] = 1'b0;
    end
    #(CLK_HALF - 1);
    clk_sys = 1'b0;
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycles);
    #(CLK_HALF - SETTLE);
  endtask

  task automatic offer(input int pct[NUM_SRC]);
    for (int s = 0; s < NUM_SRC; s++)
      if (!src_valid[s] && $urandom_range(99) < pct[s]) begin
        src_valid[s] = 1'b1;
        src_data[s]  = new_record(s);
      end
  endtask

  int seed = 0;
  initial begin
    int pct[NUM_SRC];
    int ready_pct;
    int out_before, cycles_before;
    real rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_evt_arb seed=%0d", seed);
    for (int s = 0; s < NUM_SRC; s++) src_data[s] = $urandom;
    rst_sys = 1'b1;
    tick();
    tick();
    rst_sys = 1'b0;
    // Directed: all three waiting, sink stalled, then released: priority
    // order bucket, selftest, cfg.
    pct = '{100, 100, 100};
    offer(pct);
    m_evt_ready = 1'b0;
    tick();
    pct = '{0, 0, 0};
    for (int c = 0; c < 3; c++) tick();
    m_evt_ready = 1'b1;
    for (int c = 0; c < 6; c++) tick();
    // Throughput: every source always offering, sink always ready.
    pct = '{100, 100, 100};
    for (int c = 0; c < 16; c++) begin
      offer(pct);
      tick();
    end
    out_before = n_out;
    cycles_before = cycles;
    for (int c = 0; c < RATE_WINDOW; c++) begin
      offer(pct);
      tick();
    end
    rate = real'(n_out - out_before) / real'(cycles - cycles_before);
    $display("FIGURE xchk_arb_records_per_cycle value=%0.4f target=%0.0f", rate, RATE_TARGET);
    if (rate < RATE_TARGET) fail("fewer than one record a cycle with the sink always ready");
    // Random segments, rst_sys in operation.
    for (int c = 0; c < RUN_CYCLES; c++) begin
      if (c % SEGMENT_CYCLES == 0) begin
        for (int s = 0; s < NUM_SRC; s++) pct[s] = $urandom_range(100);
        ready_pct = $urandom_range(100);
      end
      offer(pct);
      m_evt_ready = $urandom_range(99) < ready_pct;
      rst_sys = $urandom_range(999) < 2;
      tick();
    end
    $display("INFO taken bucket=%0d selftest=%0d cfg=%0d out=%0d stalled=%0d", n_taken[0],
             n_taken[1], n_taken[2], n_out, n_stall_holds);
    if (n_taken[2] == 0 || n_stall_holds == 0) fail("low-priority source or stall not exercised");
    if (errors == 0) $display("PASS tb_xchk_evt_arb seed=%0d cycles=%0d", seed, cycles);
    else $fatal(1, "FAIL tb_xchk_evt_arb seed=%0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
