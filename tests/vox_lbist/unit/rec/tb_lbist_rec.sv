// vox_lbist_rec against the specification's records: START at each start
// edge, one PIN_FAIL per failing pin in pin order and SUMMARY at the end,
// their layouts, lost 0, sending, under random m_rec back-pressure and
// rst_sys at random points. Instances at 16, 3 and 256 pins.

module tb_lbist_rec_core #(
    parameter int N_BIDIR = 16,
    parameter int RUNS = 200
) (
    input  logic clk_sys,
    output bit   finished,
    output int   errors
);

  logic rst_sys = 1'b1;
  logic run_start = 1'b0, run_end = 1'b0;
  logic [1:0] start_src = 2'd2;
  logic [3:0] cause = 4'd0;
  logic [9:0] first_fail = 10'h3FF;
  logic [8:0] fail_count = 9'd0;
  logic [2*N_BIDIR-1:0] kinds = '0;
  wire sending, m_rec_valid;
  logic m_rec_ready = 1'b0;
  wire [31:0] m_rec_data;

  vox_lbist_rec #(
      .N_BIDIR(N_BIDIR)
  ) u_dut (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .run_start  (run_start),
      .start_src  (start_src),
      .run_end    (run_end),
      .cause      (cause),
      .first_fail (first_fail),
      .fail_count (fail_count),
      .kinds      (kinds),
      .sending    (sending),
      .m_rec_valid(m_rec_valid),
      .m_rec_ready(m_rec_ready),
      .m_rec_data (m_rec_data)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL N_BIDIR=%0d t=%0t %s", N_BIDIR, $time, msg);
  endtask

  // Expected records, in order, from the spec's layouts.
  logic [31:0] expq[$];
  function automatic logic [31:0] rec_word(input logic [3:0] typ, input logic [6:0] tag,
                                           input logic [19:0] val);
    return {typ, 1'b0, tag, val};
  endfunction

  int ready_pct = 100;
  int taken = 0, pin_recs = 0, summaries = 0, starts = 0;
  logic prev_valid = 0;
  logic [31:0] prev_data;
  bit prev_stall = 0;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      expq.delete();
      prev_stall = 0;
    end else begin
      // Stream rule: a record offered and not taken stays with its data.
      if (prev_stall && !(m_rec_valid && m_rec_data == prev_data))
        fail("record withdrawn or changed before ready");
      // sending: a record waiting or pins still to walk.
      if (sending != (expq.size() != 0))
        fail($sformatf("sending %b with %0d records outstanding", sending, expq.size()));
      if (m_rec_valid && m_rec_ready) begin
        if (expq.size() == 0) fail($sformatf("unexpected record %08h", m_rec_data));
        else begin
          if (m_rec_data != expq[0])
            fail($sformatf("record %08h expected %08h", m_rec_data, expq[0]));
          case (expq[0][31:28])
            4'h1: pin_recs++;
            4'h2: summaries++;
            default: starts++;
          endcase
          void'(expq.pop_front());
        end
        taken++;
      end
      prev_stall = m_rec_valid && !m_rec_ready;
      prev_data  = m_rec_data;
      // Records that this edge makes due.
      if (run_start) expq.push_back(rec_word(4'h4, 7'h0, {18'h0, start_src}));
      if (run_end) begin
        for (int p = 0; p < N_BIDIR; p++)
        if (kinds[2*p+:2] != 2'd0)
          expq.push_back(rec_word(4'h1, {5'h0, kinds[2*p+:2]}, {12'h0, 8'(p)}));
        expq.push_back(rec_word(4'h2, {2'b00, cause == 4'd0, cause}, {1'b0, fail_count, first_fail}
                       ));
      end
    end
  end

  // Reset values, seen after an edge that sampled rst_sys high.
  logic rst_seen = 1'b0;
  always @(posedge clk_sys) begin
    if (rst_sys && rst_seen && (m_rec_valid !== 1'b0 || sending !== 1'b0))
      fail("m_rec_valid or sending not 0 after an edge that sampled rst_sys");
    rst_seen <= rst_sys;
  end

  always @(negedge clk_sys) m_rec_ready <= ($urandom_range(99) < ready_pct);

  // ---------------------------------------------------------------- stimulus
  task automatic random_results();
    int n;
    n = 0;
    kinds = '0;
    case ($urandom_range(
        4
    ))
      0: ;  // pass
      1: for (int p = 0; p < N_BIDIR; p++) kinds[2*p+:2] = 2'($urandom_range(3, 1));
      2: kinds[2*$urandom_range(N_BIDIR-1)+:2] = 2'($urandom_range(3, 1));
      default:
      for (int p = 0; p < N_BIDIR; p++)
        if ($urandom_range(7) == 0) kinds[2*p+:2] = 2'($urandom_range(3, 1));
    endcase
    for (int p = 0; p < N_BIDIR; p++) if (kinds[2*p+:2] != 0) n++;
    fail_count = 9'(n);
    first_fail = (n == 0) ? 10'h3FF : 10'($urandom_range(1022));
    if (n == 0) cause = ($urandom_range(2) == 0) ? 4'($urandom_range(6, 1)) : 4'd0;
    else cause = ($urandom_range(3) == 0) ? 4'($urandom_range(6, 1)) : 4'd4;
    if (cause == 4'd4 && n == 0) cause = 4'd6;
  endtask

  task automatic clear_results();
    cause = 4'd0;
    first_fail = 10'h3FF;
    fail_count = 9'd0;
    kinds = '0;
  endtask

  initial begin
    int mode;
    errors = 0;
    repeat (5) @(negedge clk_sys);
    rst_sys = 1'b0;
    for (int r = 0; r < RUNS; r++) begin
      ready_pct = (r % 4 == 0) ? 100 : $urandom_range(95, 5);
      mode = $urandom_range(9);
      while (sending) @(negedge clk_sys);
      repeat ($urandom_range(6)) @(negedge clk_sys);
      // Start edge: the checker clears its results at the same edge.
      start_src = ($urandom_range(1) == 0) ? 2'd1 : 2'd2;
      run_start = 1'b1;
      @(negedge clk_sys);
      run_start = 1'b0;
      start_src = 2'($urandom);
      clear_results();
      repeat ($urandom_range(200, 3)) @(negedge clk_sys);
      random_results();
      repeat ($urandom_range(5)) @(negedge clk_sys);
      if (mode == 9) begin
        // rst_sys in operation: a run in progress is lost, no SUMMARY.
        repeat ($urandom_range(40)) @(negedge clk_sys);
        rst_sys = 1'b1;
        repeat ($urandom_range(8, 4)) @(negedge clk_sys);
        rst_sys = 1'b0;
        clear_results();
        continue;
      end
      run_end = 1'b1;
      @(negedge clk_sys);
      run_end = 1'b0;
      if (mode == 8) begin
        // rst_sys while the records are being sent.
        repeat ($urandom_range(2 * N_BIDIR, 0)) @(negedge clk_sys);
        rst_sys = 1'b1;
        repeat ($urandom_range(8, 4)) @(negedge clk_sys);
        rst_sys = 1'b0;
        clear_results();
        continue;
      end
      // Results hold until the next start edge.
      for (int t = 0; t < 200 * (N_BIDIR + 4) && sending; t++) @(negedge clk_sys);
      if (sending) fail("records not all sent");
    end
    repeat (20) @(negedge clk_sys);
    if (expq.size() != 0) fail($sformatf("%0d records never sent", expq.size()));
    $display("INFO N_BIDIR=%0d records taken %0d: START %0d, PIN_FAIL %0d, SUMMARY %0d", N_BIDIR,
             taken, starts, pin_recs, summaries);
    if (summaries < RUNS / 2) fail("too few SUMMARY records");
    finished = 1;
  end
endmodule

module tb_lbist_rec;
  logic clk_sys = 1'b0;
  always #5 clk_sys = ~clk_sys;
  bit fin_a, fin_b, fin_c;
  int err_a, err_b, err_c;
  int seed;

  tb_lbist_rec_core #(
      .N_BIDIR(16)
  ) u_a (
      .clk_sys (clk_sys),
      .finished(fin_a),
      .errors  (err_a)
  );
  tb_lbist_rec_core #(
      .N_BIDIR(3)
  ) u_b (
      .clk_sys (clk_sys),
      .finished(fin_b),
      .errors  (err_b)
  );
  tb_lbist_rec_core #(
      .N_BIDIR(256),
      .RUNS   (60)
  ) u_c (
      .clk_sys (clk_sys),
      .finished(fin_c),
      .errors  (err_c)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (fin_a && fin_b && fin_c);
    if (err_a == 0 && err_b == 0 && err_c == 0) $display("PASS tb_lbist_rec seed=%0d", seed);
    else $display("FAIL tb_lbist_rec seed=%0d errors=%0d,%0d,%0d", seed, err_a, err_b, err_c);
    $finish;
  end
  initial begin
    #400000000;
    $display("FAIL watchdog");
    $finish;
  end
endmodule
