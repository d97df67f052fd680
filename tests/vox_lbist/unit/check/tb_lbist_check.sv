// vox_lbist_check fed with TDO word streams built from the specification's
// program (Capture-IR, IDCODE, Capture-IR, BYPASS, Capture-IR, Capture-IR,
// then one DR scan of NW words per pattern), against a model of the judge:
// per-pin fail/read0/read1 flags, kinds, first failing pattern, count, the
// causes and their order, guard level and ABORT. Two instances: the
// defaults, and 20 pins, 3 inputs, an 8-bit IR, another IDCODE and no
// Capture-IR guard bit (IR_GUARD_BIT -1).

module tb_lbist_check_core #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4,
    parameter int IR_LEN = 5,
    parameter logic [31:0] IDCODE = 32'h1B5C_A0C3,
    parameter int IR_GUARD_BIT = 2,
    parameter int RUNS = 120
) (
    input  logic clk_sys,
    output bit   finished,
    output int   errors
);

  localparam int W = $clog2(N_BIDIR + 2);
  localparam int L = 3 * N_BIDIR + N_IN;
  localparam int NW = (L + 31) / 32;
  localparam int NB = (N_BIDIR + 15) / 16;

  logic rst_sys = 1'b1;
  logic run_start = 1'b0;
  logic tdo_valid = 1'b0;
  logic [31:0] tdo_data = '0;
  logic [N_BIDIR-1:0] drive_mask = '0;
  wire [9:0] judge_number;
  logic [N_BIDIR-1:0] judge_pattern;
  logic guard_level = 1'b0, watch_guard = 1'b0, abort_hit = 1'b0;
  wire integrity_judged, ext_ir_judged, stop, check_idle;
  wire [3:0] cause;
  wire [9:0] first_fail;
  wire [8:0] fail_count;
  wire [2*N_BIDIR-1:0] kinds;
  wire [31:0] idcode_seen;
  wire [IR_LEN-1:0] ir_seen;

  vox_lbist_check #(
      .N_BIDIR     (N_BIDIR),
      .N_IN        (N_IN),
      .IR_LEN      (IR_LEN),
      .IDCODE      (IDCODE),
      .IR_GUARD_BIT(IR_GUARD_BIT)
  ) u_dut (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .run_start       (run_start),
      .tdo_valid       (tdo_valid),
      .tdo_data        (tdo_data),
      .drive_mask      (drive_mask),
      .judge_number    (judge_number),
      .judge_pattern   (judge_pattern),
      .guard_level     (guard_level),
      .watch_guard     (watch_guard),
      .abort_hit       (abort_hit),
      .integrity_judged(integrity_judged),
      .ext_ir_judged   (ext_ir_judged),
      .stop            (stop),
      .check_idle      (check_idle),
      .cause           (cause),
      .first_fail      (first_fail),
      .fail_count      (fail_count),
      .kinds           (kinds),
      .idcode_seen     (idcode_seen),
      .ir_seen         (ir_seen)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL N_BIDIR=%0d t=%0t %s", N_BIDIR, $time, msg);
  endtask

  // ---------------------------------------------------------------- patterns
  int pset = 1;
  function automatic int n_patterns(input int s);
    return ((s & 1) ? 2 * W : 0) + ((s & 2) ? 2 * N_BIDIR : 0);
  endfunction
  function automatic logic pat_val(input int s, input int k, input int p);
    int b, code, i;
    code = p + 1;
    b = (s & 1) ? 2 * W : 0;
    if ((s & 1) && k < W) return code[k];
    if ((s & 1) && k < 2 * W) return ~code[k-W];
    i = k - b;
    if (i < N_BIDIR) return (p == i);
    return (p != i - N_BIDIR);
  endfunction
  // The expected pattern of the scan being judged, from this model.
  always_comb
    for (int p = 0; p < N_BIDIR; p++)
      judge_pattern[p] = (int'(judge_number) < n_patterns(pset)) ?
          pat_val(pset, int'(judge_number), p) : 1'b0;

  // ---------------------------------------------------------------- pin behaviour
  // 0 good, 1 reads 0, 2 reads 1, 3 reads the inverse, 4 random.
  int behaviour[N_BIDIR];
  function automatic logic pin_read(input int k, input int p);
    logic v;
    v = pat_val(pset, k, p);
    case (behaviour[p])
      1: return 1'b0;
      2: return 1'b1;
      3: return ~v;
      4: return 1'($urandom_range(1));
      default: return v;
    endcase
  endfunction

  // ---------------------------------------------------------------- stream
  int gap_max = 30;
  task automatic put_word(input logic [31:0] w);
    repeat ($urandom_range(gap_max, 2)) @(negedge clk_sys);
    tdo_valid = 1'b1;
    tdo_data  = w;
    @(negedge clk_sys);
    tdo_valid = 1'b0;
    tdo_data  = $urandom;
  endtask

  function automatic logic [31:0] ir_word(input logic [IR_LEN-1:0] v);
    return 32'(v);
  endfunction

  logic [IR_LEN-1:0] good_ir;
  initial begin
    good_ir = '0;
    good_ir[0] = 1'b1;
  end

  // Expected results of the pin scans.
  logic [N_BIDIR-1:0] x_fail;
  logic [1:0] x_kind[N_BIDIR];
  int x_first, x_count;

  task automatic pin_scans(input int n_scans);
    logic [N_BIDIR-1:0] r0, r1;
    logic [NW*32-1:0] cells;
    x_fail = '0;
    r0 = '0;
    r1 = '0;
    x_first = 1023;
    for (int k = 0; k < n_scans; k++) begin
      cells = '0;
      for (int c = 0; c < L; c++) cells[c] = $urandom_range(1);
      for (int p = 0; p < N_BIDIR; p++) begin
        logic rd;
        rd = pin_read(k, p);
        cells[3*p+2] = rd;
        if (drive_mask[p]) begin
          if (rd != pat_val(pset, k, p)) begin
            x_fail[p] = 1'b1;
            if (x_first == 1023) x_first = k;
          end
          if (rd) r1[p] = 1'b1;
          else r0[p] = 1'b1;
        end
      end
      for (int i = 0; i < NW; i++)
      put_word(
          cells[32*i+:32] & ((i == NW - 1 && L % 32 != 0) ? (32'hFFFFFFFF >> (32 - L % 32)) : 32'hFFFFFFFF));
    end
    x_count = 0;
    for (int p = 0; p < N_BIDIR; p++) begin
      x_kind[p] = !x_fail[p] ? 2'd0 : !r1[p] ? 2'd1 : !r0[p] ? 2'd2 : 2'd3;
      if (x_fail[p]) x_count++;
    end
  endtask

  task automatic start_run();
    @(negedge clk_sys);
    run_start = 1'b1;
    @(negedge clk_sys);
    run_start   = 1'b0;
    watch_guard = 1'b1;
  endtask

  task automatic settle();
    int waited = 0;
    repeat (4) @(negedge clk_sys);
    while (!check_idle && waited < 100) begin
      @(negedge clk_sys);
      waited++;
    end
    if (!check_idle) fail("check_idle not back after the last word");
  endtask

  task automatic expect_results(input int x_cause, input int first, input int count,
                                input bit kinds_too);
    if (cause !== 4'(x_cause)) fail($sformatf("cause %0d, expected %0d", cause, x_cause));
    if (first_fail !== 10'(first))
      fail($sformatf("first failing pattern %0d, expected %0d", first_fail, first));
    if (fail_count !== 9'(count))
      fail($sformatf("fail count %0d, expected %0d", fail_count, count));
    if (kinds_too)
      for (int p = 0; p < N_BIDIR; p++) begin
        if (kinds[2*p+:2] !== x_kind[p])
          fail($sformatf("pin %0d kind %0d, expected %0d", p, kinds[2*p+:2], x_kind[p]));
      end
    if ((x_cause == 0 || x_cause == 4) != !stop && x_cause != 4)
      fail($sformatf("stop %0d with cause %0d", stop, x_cause));
  endtask

  // The chain words of INTEGRITY and EXTEST_IR; bad selects which is broken.
  // Returns the cause the first broken word gives.
  task automatic chain_words(input int bad_word, input logic [31:0] bad_value, output bit stopped);
    logic [31:0] words[6];
    logic [IR_LEN-1:0] irw;
    int waited;
    irw = good_ir;
    words[0] = ir_word(irw);
    words[1] = IDCODE;
    words[2] = ir_word(irw);
    words[3] = 32'h4A;
    words[4] = ir_word(irw);
    words[5] = ir_word(irw);
    if (bad_word >= 0) words[bad_word] = bad_value;
    stopped = 0;
    for (int i = 0; i < 6; i++) begin
      put_word(words[i]);
      if (i == 3 || i == 5) begin
        waited = 0;
        while (!(i == 3 ? integrity_judged : ext_ir_judged) && waited < 20) begin
          @(negedge clk_sys);
          waited++;
        end
        if (waited >= 20)
          fail($sformatf(
               "%s not raised after word %0d", i == 3 ? "integrity_judged" : "ext_ir_judged", i + 1
               ));
      end
      if (bad_word >= 0 && i >= bad_word) begin
        repeat (4) @(negedge clk_sys);
        if (!stop)
          fail($sformatf("stop not raised after bad word %0d (%08h)", bad_word, bad_value));
        stopped = 1;
        return;
      end
    end
  endtask

  function automatic logic [N_BIDIR-1:0] rand_mask(input int pct);
    logic [N_BIDIR-1:0] m;
    for (int p = 0; p < N_BIDIR; p++) m[p] = ($urandom_range(99) < pct);
    return m;
  endfunction

  int n_pin_runs = 0, n_chain_runs = 0, n_guard_runs = 0, n_abort_runs = 0;

  task automatic pin_run();
    bit st;
    pset = $urandom_range(3, 1);
    drive_mask = ($urandom_range(3) == 0) ? '1 : rand_mask(60);
    for (int p = 0; p < N_BIDIR; p++)
      behaviour[p] = ($urandom_range(3) == 0) ? $urandom_range(4, 1) : 0;
    start_run();
    chain_words(-1, 0, st);
    pin_scans(n_patterns(pset));
    settle();
    expect_results(x_count != 0 ? 4 : 0, x_first, x_count, 1'b1);
    if (idcode_seen !== IDCODE) fail($sformatf("idcode_seen %08h", idcode_seen));
    if (ir_seen !== good_ir) fail($sformatf("ir_seen %h", ir_seen));
    n_pin_runs++;
  endtask

  task automatic chain_run();
    bit st;
    int which, x_cause;
    logic [31:0] v;
    logic [IR_LEN-1:0] irw;
    drive_mask = '1;
    pset = 1;
    which = $urandom_range(5);
    irw = IR_LEN'($urandom);
    case (which)
      1: begin
        v = IDCODE ^ (32'h1 << $urandom_range(31));
        x_cause = 2;
      end
      3: begin
        // TDO stuck 0 or 1, no delay (A5), two-period delay, IDCODE in its place.
        case ($urandom_range(
            4
        ))
          0: v = 32'h00;
          1: v = 32'hFF;
          2: v = 32'hA5;
          3: v = 32'h94;
          default: v = IDCODE;
        endcase
        x_cause = 3;
      end
      default: begin
        // A Capture-IR word with bits [1:0] not 01: 00, 11, 10.
        irw[1:0] = 2'($urandom_range(2)) ^ 2'b01;
        if (irw[1:0] == 2'b01) irw[1:0] = 2'b11;
        v = ir_word(irw);
        x_cause = 1;
      end
    endcase
    start_run();
    chain_words(which, v, st);
    settle();
    for (int p = 0; p < N_BIDIR; p++) x_kind[p] = 0;
    x_fail = '0;
    expect_results(x_cause, 1023, 0, 1'b1);
    n_chain_runs++;
  endtask

  // Guard: the Capture-IR guard bit (with [1:0] = 01), or the level.
  task automatic guard_run();
    bit st;
    int mode;
    drive_mask = '1;
    pset = 1;
    for (int p = 0; p < N_BIDIR; p++) behaviour[p] = 0;
    mode = (IR_GUARD_BIT >= 0) ? $urandom_range(1) : 1;
    start_run();
    if (mode == 0) begin
      logic [IR_LEN-1:0] irw;
      int which;
      irw = good_ir;
      irw[IR_GUARD_BIT] = 1'b1;
      which = $urandom_range(3);
      which = (which == 1) ? 0 : (which == 3) ? 5 : which;
      chain_words(which, ir_word(irw), st);
    end else begin
      int at;
      at = $urandom_range(2 * W);
      chain_words(-1, 0, st);
      fork
        pin_scans(n_patterns(pset));
        begin
          repeat (at * 40) @(negedge clk_sys);
          guard_level = 1'b1;
        end
      join
    end
    settle();
    guard_level = 1'b0;
    if (cause !== 4'd5) fail($sformatf("guard run (mode %0d): cause %0d", mode, cause));
    if (!stop) fail("guard: stop low");
    n_guard_runs++;
  endtask

  // ABORT in the middle of the pin scans; pin fails before it still flag.
  task automatic abort_run();
    bit st;
    drive_mask = '1;
    pset = 1;
    for (int p = 0; p < N_BIDIR; p++) behaviour[p] = 0;
    start_run();
    chain_words(-1, 0, st);
    fork
      pin_scans(n_patterns(pset));
      begin
        repeat ($urandom_range(400, 1)) @(negedge clk_sys);
        abort_hit = 1'b1;
        @(negedge clk_sys);
        abort_hit = 1'b0;
      end
    join
    settle();
    if (cause !== 4'd6) fail($sformatf("abort: cause %0d", cause));
    n_abort_runs++;
  endtask

  // The guard level before INTEGRITY (watch_guard low) is ignored.
  task automatic guard_unwatched_run();
    bit st;
    start_run();
    watch_guard = 1'b0;
    guard_level = 1'b1;
    repeat (20) @(negedge clk_sys);
    guard_level = 1'b0;
    watch_guard = 1'b1;
    drive_mask = '1;
    pset = 1;
    for (int p = 0; p < N_BIDIR; p++) behaviour[p] = 0;
    chain_words(-1, 0, st);
    pin_scans(n_patterns(pset));
    settle();
    expect_results(0, 1023, 0, 1'b1);
  endtask

  initial begin
    errors   = 0;
    finished = 0;
    repeat (6) @(negedge clk_sys);
    rst_sys = 1'b0;
    repeat (3) @(negedge clk_sys);
    if (cause !== 0 || first_fail !== 10'd1023 || fail_count !== 0 || kinds !== '0)
      fail("results not cleared after rst_sys");
    guard_unwatched_run();
    for (int i = 0; i < RUNS; i++) begin
      int r;
      r = $urandom_range(9);
      gap_max = ($urandom_range(1)) ? 6 : 40;
      if (r < 5) pin_run();
      else if (r < 7) chain_run();
      else if (r < 8) guard_run();
      else if (r < 9) abort_run();
      else begin
        // rst_sys in the middle of a run clears the results.
        fork
          pin_run();
          begin
            repeat ($urandom_range(2000, 10)) @(negedge clk_sys);
          end
        join_any
        disable fork;
        tdo_valid = 1'b0;
        rst_sys   = 1'b1;
        repeat (4) @(negedge clk_sys);
        rst_sys = 1'b0;
        @(negedge clk_sys);
        if (cause !== 0 || first_fail !== 10'd1023 || fail_count !== 0 || kinds !== '0)
          fail("results not cleared by rst_sys in a run");
      end
    end
    $display(
        "FIGURE unit_lbist_check_N%0d_runs value=%0d pin, %0d chain, %0d guard, %0d abort target=all as the model",
        N_BIDIR, n_pin_runs, n_chain_runs, n_guard_runs, n_abort_runs);
    finished = 1;
  end

endmodule

module tb_lbist_check;
  logic clk_sys = 1'b0;
  always #5 clk_sys = ~clk_sys;
  bit fin_a, fin_b;
  int err_a, err_b;
  int seed;

  tb_lbist_check_core #(
      .N_BIDIR(16)
  ) u_a (
      .clk_sys (clk_sys),
      .finished(fin_a),
      .errors  (err_a)
  );
  tb_lbist_check_core #(
      .N_BIDIR     (20),
      .N_IN        (3),
      .IR_LEN      (8),
      .IDCODE      (32'h2E7F_3A95),
      .IR_GUARD_BIT(-1)
  ) u_b (
      .clk_sys (clk_sys),
      .finished(fin_b),
      .errors  (err_b)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (fin_a && fin_b);
    if (err_a == 0 && err_b == 0) $display("PASS tb_lbist_check seed=%0d", seed);
    else $display("FAIL tb_lbist_check seed=%0d errors=%0d,%0d", seed, err_a, err_b);
    $finish;
  end
  initial begin
    #200000000;
    $display("FAIL watchdog");
    $finish;
  end
endmodule
