// vox_lbist_seq against the specification's program: every word on s_cmd
// is compared with a list built from the phase table (TRST, MOVEs, SHIFTs
// with their TDI data, the PATTERNS TMS words, END and its TRST after a
// stop), under random ready back-pressure, stop, START while busy and rst_sys
// at random points, then a stop at every command word and in both waits;
// the guard watch and run_cycles each edge; models of the checker, the
// selector and the engine handshakes.

module tb_lbist_seq_core #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4,
    parameter int IR_LEN = 5,
    parameter logic [IR_LEN-1:0] IDCODE_OP = 5'b00001,
    parameter logic [IR_LEN-1:0] SAMPLE_OP = 5'b00010,
    parameter logic [IR_LEN-1:0] EXTEST_OP = 5'b00110,
    parameter logic [N_BIDIR-1:0] SAFE_O = '0,
    parameter int AUTO_START = 0,
    parameter int RUNS = 150
) (
    input  logic clk_sys,
    output bit   finished,
    output int   errors
);

  localparam int W = $clog2(N_BIDIR + 2);
  localparam int L = 3 * N_BIDIR + N_IN;
  localparam int NW = (L + 31) / 32;

  logic rst_sys = 1'b1;
  logic start_cmd = 1'b0;
  logic [1:0] pattern_set = 2'd1;
  logic [N_BIDIR-1:0] drive_mask = '0;
  wire [9:0] tdi_number;
  logic [N_BIDIR-1:0] tdi_pattern;
  logic stop = 1'b0, integrity_judged = 1'b0, ext_ir_judged = 1'b0, check_idle = 1'b1;
  wire own_req;
  logic granted = 1'b0, released = 1'b1;
  wire s_cmd_valid;
  logic s_cmd_ready = 1'b0;
  wire [31:0] s_cmd_data;
  logic eng_idle = 1'b1;
  logic [3:0] eng_tap_state = 4'hF;
  wire busy, done, run_start, run_end, watch_guard, in_patterns;
  wire [ 1:0] start_src;
  wire [19:0] run_cycles;

  vox_lbist_seq #(
      .N_BIDIR   (N_BIDIR),
      .N_IN      (N_IN),
      .IR_LEN    (IR_LEN),
      .IDCODE_OP (IDCODE_OP),
      .SAMPLE_OP (SAMPLE_OP),
      .EXTEST_OP (EXTEST_OP),
      .SAFE_O    (SAFE_O),
      .AUTO_START(AUTO_START)
  ) u_dut (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .start_cmd       (start_cmd),
      .pattern_set     (pattern_set),
      .drive_mask      (drive_mask),
      .tdi_number      (tdi_number),
      .tdi_pattern     (tdi_pattern),
      .stop            (stop),
      .integrity_judged(integrity_judged),
      .ext_ir_judged   (ext_ir_judged),
      .check_idle      (check_idle),
      .own_req         (own_req),
      .granted         (granted),
      .released        (released),
      .s_cmd_valid     (s_cmd_valid),
      .s_cmd_ready     (s_cmd_ready),
      .s_cmd_data      (s_cmd_data),
      .eng_idle        (eng_idle),
      .eng_tap_state   (eng_tap_state),
      .busy            (busy),
      .done            (done),
      .run_start       (run_start),
      .start_src       (start_src),
      .run_end         (run_end),
      .watch_guard     (watch_guard),
      .in_patterns     (in_patterns),
      .run_cycles      (run_cycles)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL N_BIDIR=%0d t=%0t %s", N_BIDIR, $time, msg);
  endtask

  // ---------------------------------------------------------------- patterns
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
  // The pattern unit's answer for the sequencer's tdi_number, from this model.
  always_comb
    for (int p = 0; p < N_BIDIR; p++)
      tdi_pattern[p] = (int'(tdi_number) < n_patterns(int'(pattern_set))) ?
          pat_val(int'(pattern_set), int'(tdi_number), p) : 1'b0;

  // Cell vector of pattern k (k < 0: the safe vector).
  function automatic logic [32*NW-1:0] cells(input int s, input int k, input logic [N_BIDIR-1:0] m);
    logic [32*NW-1:0] v;
    v = '0;
    for (int p = 0; p < N_BIDIR; p++) begin
      v[3*p]   = (k >= 0 && m[p]) ? pat_val(s, k, p) : SAFE_O[p];
      v[3*p+1] = (k >= 0) ? m[p] : 1'b0;
    end
    return v;
  endfunction

  // ---------------------------------------------------------------- program
  // kind: 0 command, 1 data word; phase: 1 RESET, 2 INTEGRITY, 3 PRELOAD,
  // 4 EXTEST_IR, 5 PATTERNS, 6 END. cap_last: last data word of a CAPTURE scan.
  typedef struct {
    logic [31:0] data;
    logic [31:0] care;
    bit is_data;
    int phase;
    bit cap_last;
  } word_t;
  word_t prog[$];

  localparam logic [31:0] CARE_CMD = 32'hFEFF_FFFF;  // TDI level [24] not given by the spec
  function automatic logic [31:0] bits_mask(input int n);
    return (n >= 32) ? 32'hFFFF_FFFF : ((32'd1 << n) - 1);
  endfunction
  task automatic add(input logic [31:0] d, input logic [31:0] c, input bit dat, input int ph,
                     input bit cl = 0);
    word_t w;
    w.data = d;
    w.care = c;
    w.is_data = dat;
    w.phase = ph;
    w.cap_last = cl;
    prog.push_back(w);
  endtask
  task automatic add_move(input logic [3:0] tgt, input int ph);
    add({4'h2, 24'h0, tgt}, CARE_CMD, 0, ph);
  endtask
  task automatic add_shift(input int n, input bit cap, input logic [32*NW-1:0] v, input int ph);
    int nw;
    nw = (n + 31) / 32;
    add({4'h3, 10'h0, cap, 1'b1, 16'(n)}, CARE_CMD, 0, ph);
    for (int i = 0; i < nw; i++)
      add(v[32*i+:32], (i == nw - 1) ? bits_mask(n - 32 * i) : 32'hFFFF_FFFF, 1, ph,
          cap && (i == nw - 1));
  endtask

  task automatic build(input int s, input logic [N_BIDIR-1:0] m);
    int np;
    np = n_patterns(s);
    prog.delete();
    add({4'h5, 12'h0, 16'd1}, CARE_CMD, 0, 1);
    add_move(4'hF, 1);
    add_move(4'hA, 2);
    add_shift(IR_LEN, 1, (32 * NW)'(IDCODE_OP), 2);
    add_move(4'h2, 2);
    add_shift(32, 1, (32 * NW)'(32'hFFFF_FFFF), 2);
    add_move(4'hA, 2);
    add_shift(IR_LEN, 1, {(32 * NW) {1'b1}}, 2);
    add_move(4'h2, 2);
    add_shift(8, 1, (32 * NW)'(8'hA5), 2);
    add_move(4'hA, 3);
    add_shift(IR_LEN, 1, (32 * NW)'(SAMPLE_OP), 3);
    add_move(4'h2, 3);
    add_shift(L, 0, cells(s, 0, m), 3);
    add_move(4'hA, 4);
    add_shift(IR_LEN, 1, (32 * NW)'(EXTEST_OP), 4);
    for (int k = 1; k <= np; k++) begin
      // TMS 1,1,0,0: period 0 in bit 0; bits at and above COUNT are ignored.
      add({4'h1, 7'h0, 5'd4, 16'h0003}, 32'hFEFF_000F, 0, 5);
      add_shift(L, 1, cells(s, (k == np) ? -1 : k, m), 5);
    end
    add_move(4'hF, 6);
  endtask

  // ---------------------------------------------------------------- monitor
  int cyc = 0;
  bit running = 0;  // a run the model follows (start edge seen)
  int pos, cap_words, stop_time, int_time, ext_time, offer_time, last_hs;
  bit hs_seen, hs_cap, hs_is_data, tlr_maybe_end, rst_prev_m = 1;
  logic [31:0] hs_data;
  bit end_taken, was_valid, integrity_seen, under_extest, any_taken;
  // END after a stop: 0 none yet, 1 the program's END (phase 6), 2 TRST then
  // MOVE Test-Logic-Reset, 3 the MOVE alone (RESET's TRST taken).
  int end_kind;
  bit stop_trst_taken;
  // Guard watch: cycle at which the tracker was first seen out of
  // Test-Logic-Reset in the run (0: not yet).
  int left_tlr_cyc;
  int start_time, end_time;
  int runs_done = 0, runs_stopped = 0, runs_full = 0;
  int int_delay = 5, ext_delay = 5, idle_hold = 0, eng_busy = 0;
  logic [3:0] eng_final = 4'hF, eng_path = 4'hF;
  logic prev_own = 0, prev_eng_idle = 1, prev_check_idle = 1, prev_done = 0, prev_run_end = 0;
  logic prev_released = 1;
  logic [3:0] prev_tap = 4'hF;
  int ready_pct = 100;
  int block_pos = -1;  // the engine holds off the program's word at this index
  int pending_int = -1, pending_ext = -1;

  always @(posedge clk_sys) begin
    cyc++;
    hs_seen = s_cmd_valid && s_cmd_ready;
    hs_data = s_cmd_data;
    hs_cap = 0;
    // Data words only replace data words of the program (a stop never cuts
    // a SHIFT short), so the word list tells them apart.
    hs_is_data = hs_seen && running && !end_taken && !stop_trst_taken && pos < prog.size() &&
        prog[pos].is_data;
    if (rst_sys) begin
      running <= 0;
    end else begin
      if (AUTO_START && rst_prev_m && !run_start) fail("AUTO_START: no run_start after rst_sys");
      // Start edge.
      if (run_start) begin
        if (running) fail("run_start while a run is in progress");
        if (!start_cmd && !(AUTO_START && rst_prev_m))
          fail("run_start without start_cmd (or, with AUTO_START, the first edge after rst_sys)");
        if (start_src != (start_cmd ? 2'd2 : 2'd1)) fail($sformatf("start_src %0d", start_src));
        build(int'(pattern_set), drive_mask);
        running <= 1;
        pos = 0;
        cap_words = 0;
        stop_time = 1 << 30;
        int_time = 1 << 30;
        ext_time = 1 << 30;
        end_taken = 0;
        end_kind = 0;
        stop_trst_taken = 0;
        left_tlr_cyc = 0;
        tlr_maybe_end = 0;
        was_valid = 0;
        integrity_seen = 0;
        under_extest = 0;
        any_taken = 0;
        start_time = cyc;
      end
      if (running && !run_start) begin
        if (!(done && !prev_done)) begin
          if (!busy) fail("busy low during a run");
          if (done) fail("done high during a run");
        end else if (busy) fail("busy high at the edge that raises done");
        if (stop && stop_time > cyc) stop_time = cyc;
        // Guard watch: from the second edge after the tracker first leaves
        // Test-Logic-Reset (the design samples the tracker at the edge after
        // it changes) through the edge that drops own_req.
        if (watch_guard !== (left_tlr_cyc != 0 && left_tlr_cyc < cyc && own_req))
          fail($sformatf(
               "watch_guard %b: tracker left TLR at %0d, own_req %b",
               watch_guard,
               left_tlr_cyc,
               own_req
               ));
        if (left_tlr_cyc == 0 && eng_tap_state != 4'hF) left_tlr_cyc = cyc;
        if (integrity_judged && int_time > cyc) int_time = cyc;
        if (ext_ir_judged && ext_time > cyc) ext_time = cyc;
        if (s_cmd_valid && !was_valid) offer_time = cyc;
        if (under_extest && s_cmd_valid == 0 && last_hs == cyc - 1 && !end_taken)
          fail("under EXTEST: no word offered in the cycle after the last one was taken");
        if (own_req && !prev_own && any_taken) fail("own_req rose again within a run");
        if (!own_req && prev_own) begin
          if (!end_taken && !tlr_maybe_end) fail("own_req dropped before END was taken");
          if (!(prev_eng_idle && prev_tap == 4'hF && prev_check_idle))
            fail("own_req dropped without engine idle, tracker in TLR and checker idle");
        end
        if (s_cmd_valid && s_cmd_ready) begin
          word_t w;
          bit want_end, may_end;
          if (!granted || !own_req) fail("word on s_cmd while the TAP is not granted");
          if (end_taken) fail($sformatf("word %08h after END", s_cmd_data));
          else begin
            w = prog[pos];
            want_end = !w.is_data && (stop_time <= offer_time - 2) && w.phase != 6;
            may_end = !w.is_data && (stop_time <= offer_time - 1);
            if (stop_trst_taken) begin
              // END after a stop: its TRST, then the MOVE.
              if ((s_cmd_data & CARE_CMD) != {4'h2, 24'h0, 4'hF})
                fail($sformatf("after END's TRST: word %08h, expected MOVE TLR", s_cmd_data));
              end_taken = 1;
              end_kind  = 2;
              runs_stopped++;
            end else if (w.phase == 1 && pos == 1 && may_end && !want_end) begin
              // The RESET phase's MOVE TLR and END's are the same word.
              tlr_maybe_end = 1;
              pos++;
            end else if (may_end && pos <= 2 && (s_cmd_data & CARE_CMD) == {4'h2, 24'h0, 4'hF} &&
                         w.phase != 6) begin
              // RESET's TRST was taken and stands for END's: the MOVE alone.
              end_taken = 1;
              end_kind  = 3;
              runs_stopped++;
            end else if (may_end && pos != 1 && pos != 2 &&
                         (s_cmd_data & CARE_CMD) == {4'h5, 12'h0, 16'd1} && w.phase != 6) begin
              // END's TRST (at pos 0 the same word as RESET's).
              stop_trst_taken = 1;
            end else if (want_end) begin
              fail($sformatf(
                   "stop seen at %0d: word %08h offered at %0d (pos %0d), expected END%s",
                   stop_time,
                   s_cmd_data,
                   offer_time,
                   pos,
                   (pos <= 2) ? "'s MOVE" : "'s TRST"
                   ));
              end_taken = 1;
            end else if ((s_cmd_data & w.care) != (w.data & w.care)) begin
              fail($sformatf(
                   "word %0d (phase %0d%s): got %08h expected %08h care %08h",
                   pos,
                   w.phase,
                   w.is_data ? " data" : "",
                   s_cmd_data,
                   w.data,
                   w.care
                   ));
              end_taken = 1;
            end else begin
              if (w.phase == 6) begin
                end_taken = 1;
                end_kind  = 1;
                runs_full++;
              end
              if (w.phase == 3 && pos > 0 && prog[pos-1].phase == 2 && offer_time <= int_time)
                fail("PRELOAD started before integrity_judged");
              if (w.phase == 5 && prog[pos-1].phase == 4 && offer_time <= ext_time)
                fail("PATTERNS started before ext_ir_judged");
              if (w.phase == 2) integrity_seen = 1;
              if (w.phase == 5) under_extest = 1;
              if (w.cap_last) begin
                hs_cap = 1;
                cap_words++;
                if (cap_words == 4) pending_int = int_delay;
                if (cap_words == 6) pending_ext = ext_delay;
              end
              pos++;
            end
          end
          any_taken = 1;
          last_hs   = cyc;
          was_valid = 0;
        end else begin
          was_valid = s_cmd_valid;
        end
        if (done && !prev_done) begin
          if (!prev_run_end) fail("done rose without run_end strobe");
          if (!end_taken && !tlr_maybe_end) fail("done before END");
          // The done edge's number minus the start edge's.
          if (run_cycles != 20'(cyc - 1 - start_time))
            fail($sformatf(
                 "run_cycles %0d, start edge %0d, done edge %0d", run_cycles, start_time, cyc - 1));
          if (!prev_released || own_req) fail("done before the selector released the TAP");
          end_time = cyc;
          running <= 0;
          runs_done++;
        end
      end
      if (!running && !run_start) begin
        if (busy) fail("busy while idle");
        if (s_cmd_valid) fail("s_cmd_valid while idle");
        if (own_req && !prev_own) fail("own_req while idle");
        if (run_end) fail("run_end while idle");
        if (done && !prev_done && !running) fail("done rose while idle");
        if (!done && prev_done) fail("done fell without a start");
      end
    end
    prev_own = own_req;
    prev_eng_idle = eng_idle;
    prev_check_idle = check_idle;
    prev_tap = eng_tap_state;
    prev_done = done;
    prev_run_end = run_end;
    prev_released = released;
    rst_prev_m = rst_sys;
  end

  // Reset values, seen at an edge while rst_sys is still high.
  logic prev_rst = 1;
  int reset_strobes = 0;
  bit check_reset_strobe;
  string test_case;
  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "reset_strobe";
    check_reset_strobe = (test_case == "reset_strobe");
  end
  always @(posedge clk_sys) begin
    if (rst_sys && prev_rst && cyc > 2) begin
      if (busy || done || own_req || run_end || s_cmd_valid)
        fail($sformatf(
             "reset values: busy %b done %b own_req %b run_start %b run_end %b valid %b",
             busy,
             done,
             own_req,
             run_start,
             run_end,
             s_cmd_valid
             ));
      if (run_cycles != 0) fail("run_cycles not 0 in reset");
      // run_start marks the start edge; an edge that samples rst_sys high is
      // none (case reset_strobe; a known disagreement, see unit.mk).
      if (check_reset_strobe && run_start && reset_strobes++ == 0)
        fail("run_start high at an edge that samples rst_sys high");
    end
    prev_rst = rst_sys;
  end

  // ---------------------------------------------------------------- handshake models
  // Engine: random ready, busy for a few cycles after each word; tracker in
  // TLR after a MOVE to TLR or a TRST. Checker: judged flags a few cycles
  // after the 4th and 6th captured word, not idle for a while after each
  // captured word. Selector: grants and releases after random delays.
  int grant_wait = 0, release_wait = 0;
  always @(negedge clk_sys) begin
    if (rst_sys) begin
      granted <= 0;
      released <= 1;
      eng_idle <= 1;
      eng_tap_state <= 4'hF;
      eng_final = 4'hF;
      eng_path  = 4'hF;
      eng_busy  = 0;
      check_idle <= 1;
      idle_hold = 0;
      integrity_judged <= 0;
      ext_ir_judged <= 0;
      pending_int = -1;
      pending_ext = -1;
      s_cmd_ready <= 0;
    end else begin
      s_cmd_ready <= !(block_pos >= 0 && running && pos == block_pos) && ($urandom_range(
          99
      ) < ready_pct);
      if (hs_seen) begin
        eng_busy = $urandom_range(12, 2);
        eng_final = (!hs_is_data && (hs_data[31:28] == 4'h5 ||
                                     (hs_data & CARE_CMD) == {4'h2, 24'h0, 4'hF})) ? 4'hF : 4'h1;
        // Tracker while the word runs: TRST resets the TAP at once, a MOVE to
        // Test-Logic-Reset starts from where the TAP is, any other word moves
        // it out of Test-Logic-Reset.
        eng_path = hs_is_data ? 4'h2 : (hs_data[31:28] == 4'h5) ? 4'hF :
            ((hs_data & CARE_CMD) == {4'h2, 24'h0, 4'hF}) ? eng_tap_state : 4'h2;
        if (hs_cap) idle_hold = $urandom_range(15, 2);
        if (end_taken) idle_hold = $urandom_range(30, 0);
        hs_seen = 0;
      end
      if (eng_busy > 0) eng_busy--;
      eng_idle <= (eng_busy == 0);
      eng_tap_state <= (eng_busy == 0) ? eng_final : eng_path;
      if (idle_hold > 0) idle_hold--;
      check_idle <= (idle_hold == 0);
      if (pending_int == 0) integrity_judged <= 1;
      if (pending_int >= 0) pending_int--;
      if (pending_ext == 0) ext_ir_judged <= 1;
      if (pending_ext >= 0) pending_ext--;
      if (run_start) begin
        integrity_judged <= 0;
        ext_ir_judged <= 0;
      end
      if (own_req && !granted) begin
        released <= 0;
        if (grant_wait > 0) grant_wait--;
        else granted <= 1;
      end else if (!own_req && granted) begin
        granted <= 0;
      end else if (!own_req && !released) begin
        if (release_wait > 0) release_wait--;
        else released <= 1;
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  task automatic pulse_start();
    @(negedge clk_sys);
    start_cmd = 1'b1;
    @(negedge clk_sys);
    start_cmd = 1'b0;
  endtask

  task automatic do_reset(input int n);
    @(negedge clk_sys);
    rst_sys = 1'b1;
    stop = 1'b0;
    start_cmd = 1'b0;
    repeat (n) @(negedge clk_sys);
    rst_sys = 1'b0;
  endtask

  // A stop at every command word of a run, raised while the word waits for
  // the engine (which takes it afterwards), and in both judge waits: END
  // follows, its TRST first, except once RESET's TRST is issued (the MOVE
  // alone) and from the final scan's SHIFT word on (the program's END).
  task automatic directed_stops();
    bit is_data[$];
    int phase  [$];
    int n, k_final_shift, k_wait_int, k_wait_ext, k_at, kind_exp, t, n_trst;
    string where;
    pattern_set = 2'd1;
    for (int p = 0; p < N_BIDIR; p++) drive_mask[p] = 1'($urandom_range(1));
    build(1, drive_mask);
    n = prog.size();
    for (int i = 0; i < n; i++) begin
      is_data.push_back(prog[i].is_data);
      phase.push_back(prog[i].phase);
    end
    k_final_shift = n - 1 - NW - 1;
    k_wait_int = -1;
    k_wait_ext = -1;
    for (int i = n - 1; i >= 0; i--) begin
      if (phase[i] == 3) k_wait_int = i;
      if (phase[i] == 5) k_wait_ext = i;
    end
    ready_pct = 100;
    grant_wait = 3;
    release_wait = 3;
    int_delay = 30;
    ext_delay = 30;
    n_trst = 0;
    for (int k = -2; k < n; k++) begin
      if (k >= 0 && is_data[k]) continue;
      k_at = (k >= 0) ? k : (k == -1) ? k_wait_int : k_wait_ext;
      kind_exp = (k >= 0 && k <= 1) ? 3 : (k >= k_final_shift) ? 1 : 2;
      block_pos = (k >= 0) ? k : -1;
      repeat (3) @(negedge clk_sys);
      pulse_start();
      t = 0;
      while (!(running && pos == k_at && (s_cmd_valid == (k >= 0))) && t < 20000) begin
        @(negedge clk_sys);
        t++;
      end
      if (t >= 20000) fail($sformatf("directed stop %0d: word %0d never reached", k, k_at));
      stop = 1'b1;
      repeat (3) @(negedge clk_sys);
      block_pos = -1;
      for (t = 0; t < 20000 && (busy || running); t++) @(negedge clk_sys);
      if (busy) fail($sformatf("directed stop %0d: run did not end", k));
      if (k >= 0) where = "word";
      else where = "the wait before word";
      if (end_kind != kind_exp)
        fail($sformatf(
             "stop at %0s %0d (phase %0d): END kind %0d, expected %0d",
             where,
             k_at,
             phase[k_at],
             end_kind,
             kind_exp
             ));
      if (end_kind == 2) n_trst++;
      stop = 1'b0;
    end
    $display("INFO N_BIDIR=%0d directed stops: %0d ended with END's TRST", N_BIDIR, n_trst);
  endtask

  initial begin
    int mode, lim;
    errors = 0;
    repeat (5) @(negedge clk_sys);
    rst_sys = 1'b0;
    for (int r = 0; r < RUNS; r++) begin
      // Settings for this run, held while it lasts (the active set).
      if (!busy) begin
        pattern_set = 2'($urandom_range(3, 1));
        if (r % 7 == 0) pattern_set = 2'd1;
        case ($urandom_range(
            3
        ))
          0: drive_mask = '0;
          1: drive_mask = '1;
          default: for (int p = 0; p < N_BIDIR; p++) drive_mask[p] = 1'($urandom_range(1));
        endcase
      end
      ready_pct = (r % 3 == 0) ? 100 : $urandom_range(90, 20);
      grant_wait = $urandom_range(60, 0);
      release_wait = $urandom_range(60, 0);
      int_delay = $urandom_range(20, 1);
      ext_delay = $urandom_range(20, 1);
      if (!(AUTO_START && r == 0)) begin
        repeat ($urandom_range(5, 1)) @(negedge clk_sys);
        // Bad input: a second START right after the first, while busy.
        pulse_start();
        if ($urandom_range(3) == 0) pulse_start();
      end
      mode = $urandom_range(9);
      // mode 0..4 full run, 5 stop early (TAKE, RESET, INTEGRITY), 6..7 stop
      // at a random time, 8 rst_sys at a random time, 9 START words while busy.
      lim  = 200 + (30 + 4 * n_patterns(pattern_set)) * 300 / ready_pct;
      if (mode == 5) begin
        repeat ($urandom_range(120, 0)) @(negedge clk_sys);
        stop = 1'b1;
      end else if (mode >= 6 && mode <= 7) begin
        repeat ($urandom_range(lim, 0)) @(negedge clk_sys);
        stop = 1'b1;
      end else if (mode == 8) begin
        repeat ($urandom_range(lim, 0)) @(negedge clk_sys);
        do_reset($urandom_range(8, 4));
        if (AUTO_START) begin
          @(negedge clk_sys);
          if (!busy) fail("AUTO_START: no run after rst_sys");
        end
      end else if (mode == 9) begin
        repeat (4) begin
          repeat ($urandom_range(lim / 8, 1)) @(negedge clk_sys);
          pulse_start();
        end
      end
      // Wait for the run to end (or no run after a reset).
      for (int t = 0; t < 20 * lim && (busy || running); t++) @(negedge clk_sys);
      if (busy)
        fail($sformatf(
             "run did not end: mode %0d pos %0d own_req %b granted %b released %b",
             mode,
             pos,
             own_req,
             granted,
             released
             ));
      @(negedge clk_sys);
      if (running == 0 && !done && mode != 8) fail("done low after a run");
      stop = 1'b0;
    end
    directed_stops();
    $display("INFO N_BIDIR=%0d runs ended %0d (full %0d, stopped %0d)", N_BIDIR, runs_done,
             runs_full, runs_stopped);
    if (runs_full < RUNS / 4) fail("too few full runs");
    if (runs_stopped < RUNS / 10) fail("too few stopped runs");
    finished = 1;
  end
endmodule

module tb_lbist_seq;
  logic clk_sys = 1'b0;
  always #5 clk_sys = ~clk_sys;
  bit fin_a, fin_b;
  int err_a, err_b;
  int seed;

  tb_lbist_seq_core #(
      .N_BIDIR(16)
  ) u_a (
      .clk_sys (clk_sys),
      .finished(fin_a),
      .errors  (err_a)
  );
  tb_lbist_seq_core #(
      .N_BIDIR   (5),
      .N_IN      (0),
      .IR_LEN    (8),
      .IDCODE_OP (8'h11),
      .SAMPLE_OP (8'h22),
      .EXTEST_OP (8'h36),
      .SAFE_O    (5'b10110),
      .AUTO_START(1)
  ) u_b (
      .clk_sys (clk_sys),
      .finished(fin_b),
      .errors  (err_b)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (fin_a && fin_b);
    if (err_a == 0 && err_b == 0) $display("PASS tb_lbist_seq seed=%0d", seed);
    else $display("FAIL tb_lbist_seq seed=%0d errors=%0d,%0d", seed, err_a, err_b);
    $finish;
  end
  initial begin
    #400000000;
    $display("FAIL watchdog");
    $finish;
  end
endmodule
