// Unit test of vox_xchk_cfg_ctrl against the specification's configuration
// section, through the config reference model: every word kind and reject
// code, the lock on fault, poison, READ of every field (SELFTEST_PERIOD and
// the sweep count too), the self-test start and its refusal while the
// self-test is busy or the sweep due, s_cfg_ready, a random record sink and
// rst_sys in operation, at 16 pins (parameter defaults) and 20 pins (nonzero
// reset values, a nonzero reset period).

module xchk_cfg_ctrl_bench
  import xchk_cfg_model_pkg::*;
#(
    parameter int N_PINS = 16,
    parameter logic [N_PINS-1:0] RESET_SAFE_O = '0,
    parameter logic [N_PINS-1:0] RESET_SAFE_OE = '0,
    parameter int RESET_MISMATCH_WEIGHT = 4,
    parameter int RESET_FAULT_LIMIT = 32,
    parameter int RESET_SELFTEST_PERIOD = 0,
    parameter int RUN_CYCLES = 60000
) (
    output bit done,
    output int errors
);

  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_FAIL_LINES = 30;
  localparam int SEGMENT_CYCLES = 500;
  localparam int FLOW_WORDS = 1000;
  localparam int COMMIT_LATENCY_TARGET = 4;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  wire s_cfg_ready;
  logic fault = 1'b0;
  logic force_safe = 1'b0;
  logic selftest_busy = 1'b0;
  logic [1:0] fault_cause = '0;
  logic [15:0] disc_count = '0;
  logic [19:0] sweep_count = '0;
  wire [15:0] sweep_period;
  wire [N_PINS-1:0] safe_o;
  wire [N_PINS-1:0] safe_oe;
  wire [7:0] weight;
  wire [15:0] limit;
  wire [15:0] fault_level;
  wire selftest_start;
  wire [7:0] selftest_pin;
  wire m_rec_valid;
  logic m_rec_ready = 1'b0;
  wire [31:0] m_rec_data;

  vox_xchk_cfg_ctrl #(
      .N_PINS               (N_PINS),
      .RESET_SAFE_O         (RESET_SAFE_O),
      .RESET_SAFE_OE        (RESET_SAFE_OE),
      .RESET_MISMATCH_WEIGHT(RESET_MISMATCH_WEIGHT),
      .RESET_FAULT_LIMIT    (RESET_FAULT_LIMIT),
      .RESET_SELFTEST_PERIOD(RESET_SELFTEST_PERIOD)
  ) u_dut (
      .clk_sys       (clk_sys),
      .rst_sys       (rst_sys),
      .s_cfg_valid   (s_cfg_valid),
      .s_cfg_ready   (s_cfg_ready),
      .s_cfg_data    (s_cfg_data),
      .fault         (fault),
      .force_safe    (force_safe),
      .fault_cause   (fault_cause),
      .disc_count    (disc_count),
      .sweep_count   (sweep_count),
      .safe_o        (safe_o),
      .safe_oe       (safe_oe),
      .weight        (weight),
      .limit         (limit),
      .fault_level   (fault_level),
      .sweep_period  (sweep_period),
      .selftest_start(selftest_start),
      .selftest_pin  (selftest_pin),
      .selftest_busy (selftest_busy),
      .m_rec_valid   (m_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_data    (m_rec_data)
  );

  xchk_cfg_model model;
  bit reset_seen = 1'b0;
  int cycles = 0;
  int n_handshakes = 0, n_records = 0, n_selftests = 0, n_commits = 0, n_readbacks = 0;
  int last_handshake_edge = -1;
  bit commit_pending = 1'b0;
  int commit_hs_edge = 0;
  int commit_latency_max = -1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL N_PINS=%0d cycle=%0d %s", N_PINS, cycles, msg);
  endtask

  task automatic check_after();
    if (!reset_seen) return;
    if (safe_o !== model.act_o[N_PINS-1:0] || safe_oe !== model.act_oe[N_PINS-1:0])
      fail($sformatf(
           "active safe o=%h oe=%h, model o=%h oe=%h",
           safe_o,
           safe_oe,
           model.act_o[N_PINS-1:0],
           model.act_oe[N_PINS-1:0]
           ));
    if (int'(weight) != model.act_w || int'(limit) != model.act_l ||
        int'(fault_level) != model.fault_level())
      fail($sformatf(
           "active weight %0d limit %0d level %0d, model %0d %0d %0d",
           weight,
           limit,
           fault_level,
           model.act_w,
           model.act_l,
           model.fault_level()
           ));
    if (int'(sweep_period) != model.act_p)
      fail($sformatf("active SELFTEST_PERIOD %0d, model %0d", sweep_period, model.act_p));
    if (m_rec_valid !== model.rec_valid)
      fail($sformatf("m_rec_valid=%b, model %b", m_rec_valid, model.rec_valid));
    else if (m_rec_valid && m_rec_data !== model.rec_data)
      fail($sformatf("record %h, model %h (word %h)", m_rec_data, model.rec_data, model.in_word));
  endtask

  // The self-test's busy flag as the selftest unit makes it: high in the
  // cycles before the SELFTEST_BUSY_EDGES edges after a start is taken, and
  // now and then a spurious cycle (the controller must follow its input).
  int busy_left = 0;
  int busy_noise_pct = 0;

  task automatic tick();
    bit hs, taken, started;
    #(SETTLE);
    // s_cfg_ready and the self-test start, before the edge (they depend on
    // the busy input in this cycle).
    if (reset_seen && !rst_sys) begin
      if (s_cfg_ready !== model.ready(selftest_busy))
        fail($sformatf("s_cfg_ready=%b, model %b", s_cfg_ready, model.ready(selftest_busy)));
      if (selftest_start !== model.selftest_start(selftest_busy))
        fail($sformatf(
             "selftest_start=%b, model %b", selftest_start, model.selftest_start(selftest_busy)));
      else if (selftest_start && int'(selftest_pin) != model.selftest_pin())
        fail($sformatf("selftest_pin=%0d, model %0d", selftest_pin, model.selftest_pin()));
    end
    started = selftest_start && !rst_sys;
    hs = s_cfg_valid && s_cfg_ready && !rst_sys;
    taken = model.rec_valid && m_rec_ready;
    if (hs) begin
      n_handshakes++;
      last_handshake_edge = cycles;
    end
    if (taken) begin
      n_records++;
      if (model.rec_data[31:28] == REC_READBACK) n_readbacks++;
    end
    if (model.selftest_start(selftest_busy)) n_selftests++;
    model.edge_step(rst_sys, s_cfg_valid, s_cfg_data, taken, fault, force_safe, fault_cause,
                    int'(disc_count), selftest_busy, int'(sweep_count));
    if (rst_sys) begin
      reset_seen = 1'b1;
      commit_pending = 1'b0;
    end
    // A COMMIT taken at commit_hs_edge is the next word the model applies;
    // latency from its handshake to the edge that changes the active set.
    if (commit_pending && model.last_applied) begin
      commit_pending = 1'b0;
      if (model.last_commit) begin
        n_commits++;
        if (cycles - commit_hs_edge > commit_latency_max)
          commit_latency_max = cycles - commit_hs_edge;
      end
    end
    if (hs && s_cfg_data[31:24] == IDX_COMMIT) begin
      commit_pending = 1'b1;
      commit_hs_edge = cycles;
    end
    clk_sys = 1'b1;
    #1;
    check_after();
    // Source rule: a word is held until taken.
    if (hs) s_cfg_valid = 1'b0;
    if (rst_sys) busy_left = 0;
    else if (busy_left > 0) busy_left--;
    if (started) busy_left = SELFTEST_BUSY_EDGES;
    selftest_busy = busy_left > 0 || ($urandom_range(99) < busy_noise_pct);
    #(CLK_HALF - 1);
    clk_sys = 1'b0;
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycles);
    #(CLK_HALF - SETTLE);
  endtask

  // Offer a word if none is waiting.
  task automatic offer(input int pct, input int bad_pct);
    if (!s_cfg_valid && $urandom_range(99) < pct) begin
      s_cfg_valid = 1'b1;
      s_cfg_data  = rand_cfg_word(N_PINS, bad_pct, 8, 65535);
    end
  endtask

  task automatic send(input logic [31:0] w);
    int guard = 0;
    s_cfg_valid = 1'b1;
    s_cfg_data  = w;
    while (s_cfg_valid) begin
      tick();
      guard++;
      if (guard > 100) $fatal(1, "FAIL word %h never taken", w);
    end
  endtask

  // Random inputs from the bucket: fault rises now and then and stays until
  // rst_sys; the count moves.
  // force_safe is high in the cycle before the latching edge and with the
  // fault.
  bit latch_next = 1'b0;
  task automatic drive_bucket(input int fault_per_mille);
    // Now and then force_safe low while the fault is latched (the bucket
    // never does this): the lock is fault or force_safe.
    if (fault && !latch_next) force_safe = $urandom_range(9) != 0;
    if (latch_next) begin
      fault = 1'b1;
      fault_cause = 2'($urandom_range(3, 1));
      latch_next = 1'b0;
    end else if (!fault && $urandom_range(999) < fault_per_mille) begin
      force_safe = 1'b1;
      latch_next = 1'b1;
    end
    if ($urandom_range(3) == 0) disc_count = 16'($urandom);
    if ($urandom_range(7) == 0) sweep_count = 20'($urandom);
  endtask

  task automatic do_reset(input int len);
    rst_sys = 1'b1;
    fault = 1'b0;
    force_safe = 1'b0;
    latch_next = 1'b0;
    fault_cause = '0;
    for (int i = 0; i < len; i++) tick();
    rst_sys = 1'b0;
  endtask

  initial begin
    int seg_offer, seg_bad, seg_ready, seg_fault;
    int flow_start, flow_hs;
    real flow_rate;
    errors = 0;
    done = 1'b0;
    model = new(
        N_PINS,
        256'(RESET_SAFE_O),
        256'(RESET_SAFE_OE),
        RESET_MISMATCH_WEIGHT,
        RESET_FAULT_LIMIT,
        RESET_SELFTEST_PERIOD
    );
    do_reset(2);
    m_rec_ready = 1'b1;
    // Directed: a full shadow set, COMMIT, reads of every field.
    for (int b = 0; b < (N_PINS + 15) / 16; b++) begin
      send({8'(b), 8'd0, 16'h5A5A & model.bank_mask(b)});
      send({8'h10 + 8'(b), 8'd0, 16'hC3C3 & model.bank_mask(b)});
    end
    send({IDX_WEIGHT, 24'd3});
    send({IDX_LIMIT, 24'd40});
    send({IDX_COMMIT, 24'd0});
    for (int f = 0; f < 64; f++) begin
      send({2'b10, 6'(f), 24'd0});
      send({2'b11, 6'(f), 24'd0});
    end
    // Every reject code: 1 bad index, 2 bad value, 3 below minimum, then 5
    // poisoned; 6 limit below weight; 4 locked (and 6 while locked reports 4).
    send({8'h33, 24'd0});
    send({IDX_COMMIT, 24'd0});
    send({IDX_SELFTEST, 16'd0, 8'(N_PINS)});
    send({IDX_COMMIT, 24'd0});
    send({IDX_WEIGHT, 24'd0});
    send({IDX_COMMIT, 24'd0});
    send({IDX_WEIGHT, 24'd200});
    send({IDX_LIMIT, 24'd100});
    send({IDX_COMMIT, 24'd0});
    // Latching at the edge that applies the COMMIT: refused (code 4).
    force_safe = 1'b1;
    send({IDX_COMMIT, 24'd0});
    fault = 1'b1;
    fault_cause = 2'b01;
    send({IDX_COMMIT, 24'd0});
    send({IDX_LIMIT, 24'd300});
    send({IDX_COMMIT, 24'd0});
    send({8'hB0, 24'd0});
    // SELFTEST_PERIOD: 0 and 7 .. 65535 legal, 1 .. 6 code 3, bits above 16
    // code 2; the sweep count READ; 0x33 is read only (a write and a shadow
    // READ are bad indices).
    do_reset(1);
    sweep_count = 20'hA5C3E;
    send({8'h80 + IDX_SWEEP_COUNT, 24'd0});
    send({8'h80 + IDX_PERIOD, 24'd0});
    send({8'hC0 + IDX_PERIOD, 24'd0});
    send({IDX_PERIOD, 24'd7});
    send({8'hC0 + IDX_PERIOD, 24'd0});
    send({IDX_COMMIT, 24'd0});
    send({8'h80 + IDX_PERIOD, 24'd0});
    send({IDX_PERIOD, 24'd65535});
    send({IDX_COMMIT, 24'd0});
    send({IDX_PERIOD, 24'd0});
    send({IDX_COMMIT, 24'd0});
    for (int v = 1; v < SELFTEST_MIN_PERIOD; v++) begin
      send({IDX_PERIOD, 24'(v)});
      send({IDX_DISCARD, 24'd0});
    end
    send({IDX_PERIOD, 24'h01_0007});
    send({IDX_COMMIT, 24'd0});
    send({IDX_SWEEP_COUNT, 24'd0});
    send({IDX_DISCARD, 24'd0});
    send({8'hC0 + IDX_SWEEP_COUNT, 24'd0});
    send({IDX_DISCARD, 24'd0});
    send({8'h80 + IDX_SWEEP_COUNT, 24'd1});
    send({IDX_DISCARD, 24'd0});
    // A refused COMMIT (locked) keeps a written period in the shadow.
    send({IDX_PERIOD, 24'd300});
    force_safe = 1'b1;
    send({IDX_COMMIT, 24'd0});
    force_safe = 1'b0;
    send({8'hC0 + IDX_PERIOD, 24'd0});
    send({IDX_COMMIT, 24'd0});
    send({8'h80 + IDX_PERIOD, 24'd0});
    // Code 7: a SELFTEST while the self-test is busy; no poison, so the
    // next COMMIT is not refused as poisoned.
    do_reset(1);
    send({IDX_SELFTEST, 16'd0, 8'(N_PINS - 1)});
    send({IDX_SELFTEST, 16'd0, 8'd0});
    send({IDX_COMMIT, 24'd0});
    do_reset(1);
    tick();  // ready rises one edge after the release
    // Flow: accepted writes at one a cycle.
    m_rec_ready = 1'b1;
    flow_hs = n_handshakes;
    flow_start = cycles;
    for (int i = 0; i < FLOW_WORDS; i++) begin
      if (s_cfg_valid) fail("flow: a write word was not taken at once");
      s_cfg_valid = 1'b1;
      case (i % 3)
        0: s_cfg_data = {IDX_WEIGHT, 16'd0, 8'($urandom_range(255, 1))};
        1: s_cfg_data = {IDX_DISCARD, 24'd0};
        default: s_cfg_data = {8'h00, 8'd0, 16'($urandom) & model.bank_mask(0)};
      endcase
      tick();
    end
    s_cfg_valid = 1'b0;
    flow_rate   = real'(n_handshakes - flow_hs) / real'(cycles - flow_start);
    $display("FIGURE cfg_n%0d_words_without_record_per_cycle value=%0.3f target=1", N_PINS,
             flow_rate);
    if (flow_rate < 1.0) fail("writes do not flow at one a cycle");
    send({IDX_DISCARD, 24'd0});
    // Random segments.
    for (int c = 0; c < RUN_CYCLES; c++) begin
      if (c % SEGMENT_CYCLES == 0) begin
        seg_offer = $urandom_range(100);
        seg_bad = $urandom_range(40);
        seg_ready = $urandom_range(100, 10);
        seg_fault = $urandom_range(2) == 0 ? 2 : 0;
        busy_noise_pct = $urandom_range(3) == 0 ? 5 : 0;
      end
      offer(seg_offer, seg_bad);
      drive_bucket(seg_fault);
      m_rec_ready = $urandom_range(99) < seg_ready;
      if ($urandom_range(999) < 3) do_reset($urandom_range(3, 1));
      else tick();
    end
    $display("INFO N_PINS=%0d handshakes=%0d records=%0d readbacks=%0d commits=%0d selftests=%0d",
             N_PINS, n_handshakes, n_records, n_readbacks, n_commits, n_selftests);
    $display("INFO N_PINS=%0d codes: 1=%0d 2=%0d 3=%0d 4=%0d 5=%0d 6=%0d 7=%0d", N_PINS,
             model.code_count[1], model.code_count[2], model.code_count[3], model.code_count[4],
             model.code_count[5], model.code_count[6], model.code_count[7]);
    for (int k = 1; k < NUM_CODES; k++)
    if (model.code_count[k] == 0) fail($sformatf("reject code %0d never exercised", k));
    $display("FIGURE cfg_n%0d_commit_effective_after_handshake value=%0d cycles target=<=%0d",
             N_PINS, commit_latency_max, COMMIT_LATENCY_TARGET);
    if (commit_latency_max < 0 || commit_latency_max > COMMIT_LATENCY_TARGET)
      fail("COMMIT latency over target or not measured");
    $display(
        "FIGURE cfg_n%0d_commits_refused_while_forced_safe value=%0d (all code 4, checked) target=all",
        N_PINS, model.commits_refused_locked);
    done = 1'b1;
  end

endmodule

module tb_xchk_cfg_ctrl;

  localparam int N20 = 20;
  bit done16, done20;
  int errors16, errors20;
  int seed = 0;

  xchk_cfg_ctrl_bench #(
      .N_PINS(16)
  ) u_bench16 (
      .done  (done16),
      .errors(errors16)
  );
  xchk_cfg_ctrl_bench #(
      .N_PINS               (N20),
      .RESET_SAFE_O         (20'h9_1234),
      .RESET_SAFE_OE        (20'hF_00FF),
      .RESET_MISMATCH_WEIGHT(7),
      .RESET_FAULT_LIMIT    (300),
      .RESET_SELFTEST_PERIOD(100)
  ) u_bench20 (
      .done  (done20),
      .errors(errors20)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_cfg_ctrl seed=%0d", seed);
    wait (done16 && done20);
    if (errors16 == 0 && errors20 == 0) $display("PASS tb_xchk_cfg_ctrl seed=%0d", seed);
    else $fatal(1, "FAIL tb_xchk_cfg_ctrl seed=%0d: %0d + %0d errors", seed, errors16, errors20);
    $finish;
  end

endmodule
