// vox_lbist_cfg_ctrl against a model of the specification's field table:
// writes to the shadow set, COMMIT/DISCARD/poison, START and ABORT with
// their refusals (ABORT also at a run's done edge), READs of the active,
// shadow and read-only fields, every reject code, the active outputs after
// each word, records under back-pressure, rst_sys in operation. Two
// instances: 16 pins with the defaults and 20 pins, 8-bit IR, other reset
// values.

module tb_lbist_cfg_core #(
    parameter int N_BIDIR = 16,
    parameter int IR_LEN = 5,
    parameter logic [N_BIDIR-1:0] RESET_DRIVE_MASK = '0,
    parameter int RESET_HALF = 4,
    parameter int RESET_SAMPLE_DLY = 4,
    parameter int RESET_PATTERN_SET = 1,
    parameter int WORDS = 3000
) (
    input  logic clk_sys,
    output bit   finished,
    output int   errors
);

  localparam int NB = (N_BIDIR + 15) / 16;

  logic rst_sys = 1'b1;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  wire s_cfg_ready;
  logic busy = 0, run_end = 0, done = 0, pass = 0, not_ext = 0, sending = 0;
  logic [3:0] cause = 0;
  logic [9:0] first_fail = 0;
  logic [8:0] fail_count = 0;
  logic [19:0] run_cycles = 0;
  logic [31:0] idcode_seen = 0;
  logic [IR_LEN-1:0] ir_seen = 0;
  logic [2*N_BIDIR-1:0] kinds = 0;
  wire [N_BIDIR-1:0] drive_mask;
  wire [15:0] half, sample_dly;
  wire [1:0] pattern_set;
  wire start_cmd, abort_cmd;
  wire m_rec_valid;
  logic m_rec_ready = 1'b1;
  wire [31:0] m_rec_data;

  vox_lbist_cfg_ctrl #(
      .N_BIDIR          (N_BIDIR),
      .IR_LEN           (IR_LEN),
      .RESET_DRIVE_MASK (RESET_DRIVE_MASK),
      .RESET_HALF       (RESET_HALF),
      .RESET_SAMPLE_DLY (RESET_SAMPLE_DLY),
      .RESET_PATTERN_SET(RESET_PATTERN_SET)
  ) u_dut (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data (s_cfg_data),
      .busy       (busy),
      .run_end    (run_end),
      .done       (done),
      .pass       (pass),
      .not_ext    (not_ext),
      .sending    (sending),
      .cause      (cause),
      .first_fail (first_fail),
      .fail_count (fail_count),
      .run_cycles (run_cycles),
      .idcode_seen(idcode_seen),
      .ir_seen    (ir_seen),
      .kinds      (kinds),
      .drive_mask (drive_mask),
      .half       (half),
      .sample_dly (sample_dly),
      .pattern_set(pattern_set),
      .start_cmd  (start_cmd),
      .abort_cmd  (abort_cmd),
      .m_rec_valid(m_rec_valid),
      .m_rec_ready(m_rec_ready),
      .m_rec_data (m_rec_data)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL N_BIDIR=%0d t=%0t %s", N_BIDIR, $time, msg);
  endtask

  // ---------------------------------------------------------------- model
  logic [N_BIDIR-1:0] sh_mask, ac_mask;
  logic [15:0] sh_half, ac_half, sh_dly, ac_dly;
  logic [1:0] sh_pset, ac_pset;
  bit poisoned;
  int commits;

  task automatic model_reset();
    sh_mask  = RESET_DRIVE_MASK;
    ac_mask  = RESET_DRIVE_MASK;
    sh_half  = 16'(RESET_HALF);
    ac_half  = 16'(RESET_HALF);
    sh_dly   = 16'(RESET_SAMPLE_DLY);
    ac_dly   = 16'(RESET_SAMPLE_DLY);
    sh_pset  = 2'(RESET_PATTERN_SET);
    ac_pset  = 2'(RESET_PATTERN_SET);
    poisoned = 0;
    commits  = 0;
  endtask

  function automatic bit writable(input int f);
    return (f < NB) || (f >= 'h10 && f <= 'h12);
  endfunction
  function automatic bit readonly_field(input int f);
    return (f >= 'h18 && f <= 'h1F) || (f >= 'h20 && f < 'h20 + 2 * NB);
  endfunction

  function automatic logic [19:0] shadow_value(input int f);
    logic [N_BIDIR+15:0] m;
    m = {16'h0, sh_mask};
    if (f < NB) return 20'(m[16*f+:16]);
    if (f == 'h10) return 20'(sh_half);
    if (f == 'h11) return 20'(sh_dly);
    return 20'(sh_pset);
  endfunction

  function automatic logic [19:0] active_value(input int f);
    logic [  N_BIDIR+15:0] m;
    logic [2*N_BIDIR+31:0] k;
    m = {16'h0, ac_mask};
    k = {32'h0, kinds};
    if (f < NB) return 20'(m[16*f+:16]);
    case (f)
      'h10: return 20'(ac_half);
      'h11: return 20'(ac_dly);
      'h12: return 20'(ac_pset);
      'h18: return 20'({sending, poisoned, not_ext, pass, done, busy});
      'h19: return 20'(commits);
      'h1A: return 20'({first_fail, cause});
      'h1B: return 20'(fail_count);
      'h1C: return run_cycles;
      'h1D: return 20'(idcode_seen[15:0]);
      'h1E: return 20'(idcode_seen[31:16]);
      'h1F: return 20'(ir_seen);
      default: return 20'(k[16*(f-'h20)+:16]);
    endcase
  endfunction

  // Expected outcome of one word: record (or none), start/abort strobe.
  // rec_type 0 = no record.
  task automatic model_word(input logic [31:0] w, output int rec_type, output logic [6:0] rec_tag,
                            output logic [19:0] rec_val, output bit exp_start,
                            output bit exp_abort);
    logic [ 7:0] idx;
    logic [23:0] v;
    int f, code;
    idx = w[31:24];
    v = w[23:0];
    f = int'(idx[5:0]);
    rec_type = 0;
    rec_tag = idx[6:0];
    rec_val = 0;
    exp_start = 0;
    exp_abort = 0;
    code = 0;
    if (idx[7]) begin
      // READ: bit 6 the shadow set.
      if (idx[6] ? !writable(f) : !(writable(f) || readonly_field(f))) code = 1;
      else if (v != 0) code = 2;
      if (code == 0) begin
        rec_type = 7;
        rec_val  = idx[6] ? shadow_value(f) : active_value(f);
      end
    end else if (idx == 8'h40) begin
      if (v != 0) code = 2;
      else if (poisoned) code = 5;
      else if (busy) code = 4;
      if (code == 0) begin
        commits  = (commits + 1) & 20'hFFFFF;
        ac_mask  = sh_mask;
        ac_half  = sh_half;
        ac_dly   = sh_dly;
        ac_pset  = sh_pset;
        rec_type = 5;
        rec_tag  = 0;
        rec_val  = 20'(commits);
      end else if (code == 5) begin
        // A poisoned COMMIT reloads the shadow and clears the poison.
        sh_mask  = ac_mask;
        sh_half  = ac_half;
        sh_dly   = ac_dly;
        sh_pset  = ac_pset;
        poisoned = 0;
      end
      if (code != 0) begin
        rec_type = 6;
        rec_val  = 20'(code);
        if (code <= 3) poisoned = 1;
      end
      return;
    end else if (idx == 8'h41) begin
      if (v != 0) code = 2;
      if (code == 0) begin
        sh_mask  = ac_mask;
        sh_half  = ac_half;
        sh_dly   = ac_dly;
        sh_pset  = ac_pset;
        poisoned = 0;
      end
    end else if (idx[6]) begin
      // Block commands: START 0x42, ABORT 0x43; any other is a bad index.
      if (idx != 8'h42 && idx != 8'h43) code = 1;
      else if (v != 0) code = 2;
      else if (idx == 8'h42 && (busy || sending)) code = 6;
      // A run is in progress while busy, except at its done edge (run_end).
      else if (idx == 8'h43 && (!busy || run_end)) code = 7;
      if (code == 0) begin
        exp_start = (idx == 8'h42);
        exp_abort = (idx == 8'h43);
      end
      if (code != 0) begin
        rec_type = 6;
        rec_val  = 20'(code);
        if (code <= 3) poisoned = 1;
      end
      return;
    end else begin
      // Writes to the shadow set.
      if (!writable(f)) code = 1;
      else if (f < NB) begin
        logic [31:0] hi;
        hi = (16 * f + 16 > N_BIDIR) ? (32'hFFFF << (N_BIDIR - 16 * f)) & 32'hFFFF : 0;
        if (v[23:16] != 0 || (v[15:0] & hi[15:0]) != 0) code = 2;
      end else if (f == 'h12) begin
        if (v > 3) code = 2;
        else if (v < 1) code = 3;
      end else begin
        if (v[23:16] != 0) code = 2;
        else if (f == 'h10 && v < 4) code = 3;
        else if (f == 'h11 && v < 1) code = 3;
      end
      if (code == 0) begin
        if (f < NB) begin
          for (int i = 0; i < 16; i++) if (16 * f + i < N_BIDIR) sh_mask[16*f+i] = v[i];
        end else if (f == 'h10) sh_half = v[15:0];
        else if (f == 'h11) sh_dly = v[15:0];
        else sh_pset = v[1:0];
      end
    end
    if (code != 0) begin
      rec_type = 6;
      rec_val  = 20'(code);
      if (code <= 3) poisoned = 1;
    end
  endtask

  // ---------------------------------------------------------------- stream
  logic [31:0] recs[$];
  int bp_pct = 0;
  int n_start = 0, n_abort = 0;
  always @(negedge clk_sys) begin
    logic rdy;
    rdy = (bp_pct == 0) || ($urandom_range(99) >= bp_pct);
    m_rec_ready <= rdy;
    if (m_rec_valid && rdy && !rst_sys) recs.push_back(m_rec_data);
    if (start_cmd && !rst_sys) n_start++;
    if (abort_cmd && !rst_sys) n_abort++;
  end

  int codes_seen  [8];
  int n_reads = 0;

  task automatic send(input logic [31:0] w);
    int rt;
    logic [6:0] tag;
    logic [19:0] val;
    bit es, ea;
    int s0, a0, waited;
    s0 = n_start;
    a0 = n_abort;
    model_word(w, rt, tag, val, es, ea);
    @(negedge clk_sys);
    s_cfg_valid = 1'b1;
    s_cfg_data = w;
    waited = 0;
    while (!s_cfg_ready && waited < 1000) begin
      @(negedge clk_sys);
      waited++;
    end
    if (waited >= 1000) fail("s_cfg_ready stuck low");
    @(negedge clk_sys);
    s_cfg_valid = 1'b0;
    s_cfg_data = $urandom;
    waited = 0;
    if (rt != 0) begin
      while (recs.size() == 0 && waited < 1000) begin
        @(negedge clk_sys);
        waited++;
      end
      if (recs.size() == 0) fail($sformatf("word %08h: no record", w));
      else begin
        logic [31:0] r;
        r = recs.pop_front();
        if (r != {4'(rt), 1'b0, tag, val})
          fail($sformatf("word %08h: record %08h, expected %08h", w, r, {4'(rt), 1'b0, tag, val}));
        if (rt == 6) codes_seen[val[2:0]]++;
        if (rt == 7) n_reads++;
      end
    end
    repeat (3) @(negedge clk_sys);
    if (recs.size() != 0) fail($sformatf("word %08h: unexpected record %08h", w, recs.pop_front()));
    if (n_start - s0 != int'(es) || n_abort - a0 != int'(ea))
      fail($sformatf(
           "word %08h: start/abort strobes %0d/%0d, expected %0d/%0d",
           w,
           n_start - s0,
           n_abort - a0,
           es,
           ea
           ));
    check_active();
  endtask

  task automatic check_active();
    if (drive_mask !== ac_mask || half !== ac_half || sample_dly !== ac_dly || pattern_set !== ac_pset)
      fail($sformatf(
           "active set %h/%0d/%0d/%0d, expected %h/%0d/%0d/%0d",
           drive_mask,
           half,
           sample_dly,
           pattern_set,
           ac_mask,
           ac_half,
           ac_dly,
           ac_pset
           ));
  endtask

  // Active set constant while busy (checked every cycle).
  always @(negedge clk_sys)
    if (finished == 0 && !rst_sys && busy && (drive_mask !== ac_mask || half !== ac_half))
      fail("active set moved while busy");

  function automatic logic [31:0] rand_word();
    int r;
    logic [7:0] idx;
    logic [23:0] v;
    r = $urandom_range(99);
    v = 0;
    if (r < 30) begin
      // Writes to writable fields, mostly legal.
      int k;
      k   = $urandom_range(3);
      idx = (k == 0) ? 8'($urandom_range(NB - 1)) : 8'h10 + 8'(k - 1);
      if (k == 0) v = $urandom_range(3) == 0 ? 24'($urandom) : 24'($urandom & ((1 << N_BIDIR) - 1));
      else if (k == 3) v = $urandom_range(4);
      else v = ($urandom_range(4) == 0) ? 24'($urandom_range(5)) : 24'($urandom_range(300, 4));
      if (k != 0 && $urandom_range(15) == 0) v = 24'h10000 + v;
    end else if (r < 45) idx = 8'h80 + 8'($urandom_range(63));
    else if (r < 52) idx = 8'hC0 + 8'($urandom_range(63));
    else if (r < 62) idx = 8'h40;
    else if (r < 66) idx = 8'h41;
    else if (r < 76) idx = 8'h42;
    else if (r < 84) idx = 8'h43;
    else if (r < 88) idx = 8'h44 + 8'($urandom_range(59));
    else idx = 8'($urandom_range(63));
    if (r >= 30 && r < 88 && $urandom_range(19) == 0) v = 24'($urandom_range(255, 1));
    if (r >= 88) v = 24'($urandom);
    return {idx, v};
  endfunction

  task automatic randomize_status();
    busy = $urandom_range(2) == 0;
    run_end = busy && ($urandom_range(3) == 0);
    done = !busy && $urandom_range(1);
    pass = done && $urandom_range(1);
    not_ext = $urandom_range(1);
    sending = $urandom_range(3) == 0;
    cause = $urandom;
    first_fail = $urandom;
    fail_count = $urandom;
    run_cycles = $urandom;
    idcode_seen = $urandom;
    ir_seen = IR_LEN'($urandom);
    for (int i = 0; i < 2 * N_BIDIR; i++) kinds[i] = $urandom_range(1);
  endtask

  task automatic do_reset(input int len);
    @(negedge clk_sys);
    rst_sys = 1'b1;
    repeat (len) @(negedge clk_sys);
    rst_sys = 1'b0;
    recs = {};
    model_reset();
    @(negedge clk_sys);
    check_active();
  endtask

  initial begin
    errors   = 0;
    finished = 0;
    model_reset();
    repeat (6) @(negedge clk_sys);
    rst_sys = 1'b0;
    @(negedge clk_sys);
    check_active();
    // Directed: every reject code and the fields.
    busy = 0;
    send({8'h10, 24'd3});  // HALF below minimum: 3, poisons
    send({8'h40, 24'h0});  // poisoned COMMIT: 5
    send({8'h10, 24'd9});
    send({8'h11, 24'd0});  // SAMPLE_DLY 0: 3
    send({8'h41, 24'h0});  // DISCARD clears the poison
    send({8'h11, 24'd2});
    send({8'h12, 24'd0});  // PATTERN_SET 0: 3
    send({8'h41, 24'h0});
    send({8'h12, 24'd3});
    send({8'h00, 24'h0005});
    send({8'h40, 24'h0});
    send({8'h13, 24'h0});  // bad index: 1
    send({8'h41, 24'h0});
    send({8'h98, 24'h1});  // READ with a value: 2
    send({8'h41, 24'h0});
    send({8'h43, 24'h0});  // ABORT while not running: 7
    busy = 1;
    send({8'h40, 24'h0});  // COMMIT while busy: 4
    send({8'h42, 24'h0});  // START while busy: 6
    send({8'h43, 24'h0});  // ABORT accepted
    run_end = 1;
    send({8'h43, 24'h0});  // ABORT at the done edge: 7
    send({8'h40, 24'h0});  // COMMIT at the done edge: 4 (still busy)
    send({8'h42, 24'h0});  // START at the done edge: 6 (still busy)
    run_end = 0;
    send({8'h43, 24'h0});  // ABORT accepted
    busy = 0;
    sending = 1;
    send({8'h42, 24'h0});  // START while sending: 6
    sending = 0;
    send({8'h42, 24'h0});  // START accepted
    for (int f = 0; f < 64; f++) begin
      send({8'h80 + 8'(f), 24'h0});
      send({8'hC0 + 8'(f), 24'h0});
    end
    if (NB * 16 > N_BIDIR) send({8'(NB - 1), 24'hFFFF});  // bits beyond N_BIDIR: 2
    send({8'h41, 24'h0});
    // Random words, status and results changing between words, back-pressure,
    // rst_sys now and then.
    for (int i = 0; i < WORDS; i++) begin
      if ($urandom_range(7) == 0) randomize_status();
      bp_pct = (i % 500 < 250) ? 0 : 60;
      if ($urandom_range(400) == 0) do_reset($urandom_range(6, 1));
      send(rand_word());
    end
    for (int c = 1; c <= 7; c++)
    $display(
        "FIGURE unit_lbist_cfg_ctrl_N%0d_code_%0d value=%0d records target=>=1",
        N_BIDIR,
        c,
        codes_seen[c]
    );
    for (int c = 1; c <= 7; c++)
    if (codes_seen[c] == 0) fail($sformatf("reject code %0d never seen", c));
    $display(
        "FIGURE unit_lbist_cfg_ctrl_N%0d_reads value=%0d starts=%0d aborts=%0d target=as the model",
        N_BIDIR, n_reads, n_start, n_abort);
    finished = 1;
  end

endmodule

module tb_lbist_cfg_ctrl;
  logic clk_sys = 1'b0;
  always #5 clk_sys = ~clk_sys;
  bit fin_a, fin_b;
  int err_a, err_b;
  int seed;

  tb_lbist_cfg_core #(
      .N_BIDIR(16),
      .IR_LEN (5)
  ) u_a (
      .clk_sys (clk_sys),
      .finished(fin_a),
      .errors  (err_a)
  );
  tb_lbist_cfg_core #(
      .N_BIDIR          (20),
      .IR_LEN           (8),
      .RESET_DRIVE_MASK (20'hA5C3E),
      .RESET_HALF       (9),
      .RESET_SAMPLE_DLY (2),
      .RESET_PATTERN_SET(3)
  ) u_b (
      .clk_sys (clk_sys),
      .finished(fin_b),
      .errors  (err_b)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (fin_a && fin_b);
    if (err_a == 0 && err_b == 0) $display("PASS tb_lbist_cfg_ctrl seed=%0d", seed);
    else $display("FAIL tb_lbist_cfg_ctrl seed=%0d errors=%0d,%0d", seed, err_a, err_b);
    $finish;
  end
  initial begin
    #50000000;
    $display("FAIL watchdog");
    $finish;
  end
endmodule
