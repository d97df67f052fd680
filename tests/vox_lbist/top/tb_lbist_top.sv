// Top-level tests of vox_lbist driving a real vox_scan whose pins go through
// a fault-injecting pad model; diagnosis, records, READs and the engine's
// command words (observed inside vox_lbist) come from a model of the
// specification's program, patterns and judge. +test=<name> selects the
// scenario; FIGURE lines print the measured run length and bounds.

module tb_lbist_top #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4,
    parameter int IR_LEN = 5,
    parameter logic [31:0] IDCODE = 32'h1B5C_A0C3,
    parameter logic [IR_LEN-1:0] IDCODE_OP = 1,
    parameter logic [IR_LEN-1:0] SAMPLE_OP = 2,
    parameter logic [IR_LEN-1:0] EXTEST_OP = 6,
    parameter int STALL_CYCLES = 800000,
    parameter logic [N_BIDIR-1:0] SAFE_O = '0,
    parameter logic [N_BIDIR-1:0] SAFE_OE = '0,
    // The IDCODE vox_lbist expects; differs from the target's in the badid set.
    parameter logic [31:0] LB_IDCODE = IDCODE
);

  localparam int CLK_HALF = 5;
  localparam int EXT_HALF = 23;
  localparam int W = $clog2(N_BIDIR + 2);
  localparam int L = 3 * N_BIDIR + N_IN;
  localparam int NB = (N_BIDIR + 15) / 16;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int BUDGET_CYCLES = 10000;

  // Fault kinds of the pad model.
  localparam int F_NONE = 0;
  localparam int F_DRV_SA0 = 1;
  localparam int F_DRV_SA1 = 2;
  localparam int F_RCV_SA0 = 3;
  localparam int F_RCV_SA1 = 4;
  localparam int F_OPEN = 5;
  localparam int F_AND = 6;
  localparam int F_OR = 7;

  // TAP state codes (1149.1, vox_scan's encoding).
  localparam logic [3:0] T_EXIT2_DR = 4'h0, T_EXIT1_DR = 4'h1, T_SHIFT_DR = 4'h2;
  localparam logic [3:0] T_PAUSE_DR = 4'h3, T_SEL_IR = 4'h4, T_UPD_DR = 4'h5;
  localparam logic [3:0] T_CAP_DR = 4'h6, T_SEL_DR = 4'h7, T_EXIT2_IR = 4'h8;
  localparam logic [3:0] T_EXIT1_IR = 4'h9, T_SHIFT_IR = 4'hA, T_PAUSE_IR = 4'hB;
  localparam logic [3:0] T_RTI = 4'hC, T_UPD_IR = 4'hD, T_CAP_IR = 4'hE, T_TLR = 4'hF;

  // ------------------------------------------------------------------ signals
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic ext_tck = 1'b0, ext_tms = 1'b1, ext_tdi = 1'b1, ext_trst_n = 1'b1;
  wire ext_tdo, ext_tdo_oe;
  wire tgt_tck, tgt_tms, tgt_tdi, tgt_trst_n;
  wire scan_tdo, scan_tdo_oe;
  logic tgt_tdo;
  wire scan_guard;
  logic guard_force = 1'b0;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  wire s_cfg_ready;
  wire m_evt_valid;
  logic m_evt_ready = 1'b1;
  wire [31:0] m_evt_data;
  wire lbist_busy, lbist_done, lbist_pass;

  logic scan_cfg_valid = 1'b0;
  logic [31:0] scan_cfg_data = '0;
  wire scan_cfg_ready;
  wire scan_evt_valid;
  wire [31:0] scan_evt_data;

  logic [N_BIDIR-1:0] core_o = '0, core_oe = '0;
  wire [N_BIDIR+N_IN-1:0] core_i;
  wire [N_BIDIR-1:0] pad_o, pad_oe;
  logic [N_BIDIR+N_IN-1:0] pad_i;

  vox_lbist #(
      .N_BIDIR  (N_BIDIR),
      .N_IN     (N_IN),
      .IR_LEN   (IR_LEN),
      .IDCODE   (LB_IDCODE),
      .IDCODE_OP(IDCODE_OP),
      .SAMPLE_OP(SAMPLE_OP),
      .EXTEST_OP(EXTEST_OP),
      .SAFE_O   (SAFE_O)
  ) u_lbist (
      .clk_sys          (clk_sys),
      .rst_sys          (rst_sys),
      .ext_tck          (ext_tck),
      .ext_tms          (ext_tms),
      .ext_tdi          (ext_tdi),
      .ext_trst_n       (ext_trst_n),
      .ext_tdo          (ext_tdo),
      .ext_tdo_oe       (ext_tdo_oe),
      .tgt_tck          (tgt_tck),
      .tgt_tms          (tgt_tms),
      .tgt_tdi          (tgt_tdi),
      .tgt_trst_n       (tgt_trst_n),
      .tgt_tdo          (tgt_tdo),
      .tgt_tdo_oe       (scan_tdo_oe),
      .tgt_guard_tripped(scan_guard | guard_force),
      .s_cfg_valid      (s_cfg_valid),
      .s_cfg_ready      (s_cfg_ready),
      .s_cfg_data       (s_cfg_data),
      .m_evt_valid      (m_evt_valid),
      .m_evt_ready      (m_evt_ready),
      .m_evt_data       (m_evt_data),
      .lbist_busy       (lbist_busy),
      .lbist_done       (lbist_done),
      .lbist_pass       (lbist_pass)
  );

  vox_scan #(
      .N_BIDIR      (N_BIDIR),
      .N_IN         (N_IN),
      .IR_LEN       (IR_LEN),
      .IDCODE       (IDCODE),
      .IDCODE_OP    (IDCODE_OP),
      .SAMPLE_OP    (SAMPLE_OP),
      .EXTEST_OP    (EXTEST_OP),
      .STALL_CYCLES (STALL_CYCLES),
      .RESET_SAFE_O (SAFE_O),
      .RESET_SAFE_OE(SAFE_OE)
  ) u_scan (
      .tck          (scan_tck),
      .trst_n       (scan_trst_n),
      .tms          (tgt_tms),
      .tdi          (tgt_tdi),
      .tdo          (scan_tdo),
      .tdo_oe       (scan_tdo_oe),
      .clk_sys      (clk_sys),
      .rst_sys      (rst_sys),
      .core_o       (core_o),
      .core_oe      (core_oe),
      .core_i       (core_i),
      .pad_o        (pad_o),
      .pad_oe       (pad_oe),
      .pad_i        (pad_i),
      .s_cfg_valid  (scan_cfg_valid),
      .s_cfg_ready  (scan_cfg_ready),
      .s_cfg_data   (scan_cfg_data),
      .m_evt_valid  (scan_evt_valid),
      .m_evt_ready  (1'b1),
      .m_evt_data   (scan_evt_data),
      .guard_tripped(scan_guard)
  );

  always #CLK_HALF clk_sys = ~clk_sys;

  // Power-on: the target's trst_n is 1 at time 0, then 0 until the first
  // clk_sys edge has loaded vox_lbist's reset hold, then vox_lbist's
  // tgt_trst_n; a low level present from time 0 would trigger no
  // asynchronous clear in simulation.
  logic por_hi = 1'b1, por_lo = 1'b0;
  initial begin
    // The simulator's first evaluation can count trst_n's time-0 value as a
    // rising edge with the target's TDO flop still random; assertions are off
    // for that instant only (Verilator's $assertoff acts on all of them).
    $assertoff;
    #1 $asserton;
    por_hi = 1'b0;
    por_lo = 1'b1;
    #(4 * CLK_HALF) por_lo = 1'b0;
  end
  wire scan_trst_n = por_hi | (~por_lo & tgt_trst_n);
  // Power-up only, while rst_sys holds vox_lbist (and its clock switch) in
  // reset: the external TCK reaches the target directly. A two-state
  // simulation needs TCK edges under rst_sys to reset the target's record
  // FIFO write side (silicon resets it on the level), and the clock switch
  // passes no TCK until it has left reset.
  logic por_tck_direct = 1'b1;
  wire scan_tck = por_tck_direct ? ext_tck : tgt_tck;

  // ------------------------------------------------------------------ bookkeeping
  string test_name;
  int seed = 0;
  int errors = 0;
  int cycles = 0;
  always @(posedge clk_sys) cycles <= cycles + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL N_BIDIR=%0d edge=%0d %s", N_BIDIR, cycles, msg);
  endtask

  always @(posedge clk_sys)
    if (cycles == WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cycles);
      $finish;
    end

  // ------------------------------------------------------------------ pad model
  int f_kind = F_NONE;
  int f_a = 0, f_b = 1;
  logic [N_BIDIR-1:0] pull = '0;
  logic [N_IN-1:0] in_val = '0;

  // Pin levels seen by the receivers for the given driver outputs.
  function automatic logic [N_BIDIR-1:0] pads_read(input logic [N_BIDIR-1:0] o,
                                                   input logic [N_BIDIR-1:0] oe);
    logic [N_BIDIR-1:0] en, v, lvl;
    logic s;
    en = oe;
    v  = o;
    if (f_kind == F_DRV_SA0) v[f_a] = 1'b0;
    if (f_kind == F_DRV_SA1) v[f_a] = 1'b1;
    if (f_kind == F_OPEN) en[f_a] = 1'b0;
    for (int p = 0; p < N_BIDIR; p++) lvl[p] = en[p] ? v[p] : pull[p];
    if (f_kind == F_AND || f_kind == F_OR) begin
      if (en[f_a] && en[f_b]) s = (f_kind == F_AND) ? (v[f_a] & v[f_b]) : (v[f_a] | v[f_b]);
      else if (en[f_a]) s = v[f_a];
      else if (en[f_b]) s = v[f_b];
      else s = pull[f_a];
      lvl[f_a] = s;
      lvl[f_b] = s;
    end
    if (f_kind == F_RCV_SA0) lvl[f_a] = 1'b0;
    if (f_kind == F_RCV_SA1) lvl[f_a] = 1'b1;
    return lvl;
  endfunction

  always_comb pad_i = {in_val, pads_read(pad_o, pad_oe)};

  // Chain fault on the TDO that vox_lbist sees: stuck at a level from the
  // given number of Capture-DR entries of the run on (0: from the start).
  int tdo_fault = 0;  // 0 none, 1 stuck 0, 2 stuck 1
  int tdo_fault_from = 0;
  int cap_dr_count = 0;
  int cap_dr_base = 0;
  always_comb
    tgt_tdo = (tdo_fault != 0 && cap_dr_count - cap_dr_base >= tdo_fault_from) ?
        (tdo_fault == 2) : scan_tdo;

  // ------------------------------------------------------------------ TAP tracker
  logic [3:0] tap = T_TLR;
  logic [IR_LEN-1:0] ir_shift = '0;
  logic [IR_LEN-1:0] ir_cur = IDCODE_OP;

  function automatic logic [3:0] tap_next(input logic [3:0] s, input logic tms);
    case (s)
      T_TLR: return tms ? T_TLR : T_RTI;
      T_RTI: return tms ? T_SEL_DR : T_RTI;
      T_SEL_DR: return tms ? T_SEL_IR : T_CAP_DR;
      T_CAP_DR: return tms ? T_EXIT1_DR : T_SHIFT_DR;
      T_SHIFT_DR: return tms ? T_EXIT1_DR : T_SHIFT_DR;
      T_EXIT1_DR: return tms ? T_UPD_DR : T_PAUSE_DR;
      T_PAUSE_DR: return tms ? T_EXIT2_DR : T_PAUSE_DR;
      T_EXIT2_DR: return tms ? T_UPD_DR : T_SHIFT_DR;
      T_UPD_DR: return tms ? T_SEL_DR : T_RTI;
      T_SEL_IR: return tms ? T_TLR : T_CAP_IR;
      T_CAP_IR: return tms ? T_EXIT1_IR : T_SHIFT_IR;
      T_SHIFT_IR: return tms ? T_EXIT1_IR : T_SHIFT_IR;
      T_EXIT1_IR: return tms ? T_UPD_IR : T_PAUSE_IR;
      T_PAUSE_IR: return tms ? T_EXIT2_IR : T_PAUSE_IR;
      T_EXIT2_IR: return tms ? T_UPD_IR : T_SHIFT_IR;
      default: return tms ? T_SEL_DR : T_RTI;  // Update-IR
    endcase
  endfunction

  int extest_cycles = 0;
  always @(posedge scan_tck or negedge scan_trst_n) begin
    if (!scan_trst_n) begin
      tap <= T_TLR;
    end else begin
      if (tap == T_SHIFT_IR) ir_shift <= {tgt_tdi, ir_shift[IR_LEN-1:1]};
      tap <= tap_next(tap, tgt_tms);
      if (tap_next(tap, tgt_tms) == T_CAP_DR) cap_dr_count <= cap_dr_count + 1;
    end
  end
  // The IR updates on the falling edge in Update-IR; Test-Logic-Reset selects IDCODE.
  always @(negedge scan_tck or negedge scan_trst_n) begin
    if (!scan_trst_n) ir_cur <= IDCODE_OP;
    else if (tap == T_UPD_IR) ir_cur <= ir_shift;
    else if (tap == T_TLR) ir_cur <= IDCODE_OP;
  end
  wire extest_on = (ir_cur == EXTEST_OP) && (tap != T_TLR);
  always @(negedge clk_sys) if (extest_on) extest_cycles <= extest_cycles + 1;

  // Longest tgt_tck low phase while the target holds EXTEST, since low_clear.
  int low_run = 0;
  int max_low_extest = 0;
  bit low_clear = 1'b0;
  always @(negedge clk_sys) begin
    if (extest_on && !tgt_tck) low_run <= low_run + 1;
    else low_run <= 0;
    if (low_clear) max_low_extest <= 0;
    else if (extest_on && !tgt_tck && low_run + 1 > max_low_extest) max_low_extest <= low_run + 1;
  end

  // ------------------------------------------------------------------ records
  logic [31:0] res_q[$];  // types 1 .. 4
  logic [31:0] cfg_q[$];  // types 5 .. 7
  int bp_pct = 0;
  always @(negedge clk_sys) begin
    logic rdy;
    rdy = (bp_pct == 0) ? 1'b1 : ($urandom_range(99) >= bp_pct);
    m_evt_ready <= rdy;
    if (m_evt_valid && rdy && !rst_sys) begin
      if (m_evt_data[31:28] >= 4'h5 && m_evt_data[31:28] <= 4'h7) cfg_q.push_back(m_evt_data);
      else res_q.push_back(m_evt_data);
    end
  end

  // ------------------------------------------------------------------ monitors
  // Pins outside the run's drive mask: never driven, value the core's.
  bit mask_check_en = 1'b0;
  logic [N_BIDIR-1:0] run_mask = '0;
  int mask_violations = 0;
  // Pins with the core for the whole run (chain faults: no EXTEST update).
  bit core_check_en = 1'b0;
  int core_violations = 0;
  // ext_tdo_oe low while a run is in progress.
  int oe_violations = 0;
  always @(negedge clk_sys) begin
    if (mask_check_en)
      for (int p = 0; p < N_BIDIR; p++)
      if (!run_mask[p] && (pad_oe[p] !== 1'b0 || pad_o[p] !== core_o[p])) begin
        mask_violations++;
        if (mask_violations <= 3) fail($sformatf("pin %0d outside the drive mask moved", p));
      end
    if (core_check_en && (pad_o !== core_o || pad_oe !== core_oe)) begin
      core_violations++;
      if (core_violations <= 3) fail("pins left the core during a run with a chain fault");
    end
    if (lbist_busy && ext_tdo_oe !== 1'b0) begin
      oe_violations++;
      if (oe_violations <= 3) fail("ext_tdo_oe high while the run is in progress");
    end
  end
  // Catch pad changes between clk_sys edges too (they follow tgt_tck).
  always @(negedge tgt_tck)
    if (mask_check_en) begin
      #1;
      for (int p = 0; p < N_BIDIR; p++)
      if (!run_mask[p] && (pad_oe[p] !== 1'b0 || pad_o[p] !== core_o[p])) begin
        mask_violations++;
        if (mask_violations <= 3) fail($sformatf("pin %0d outside the drive mask moved (tck)", p));
      end
    end

  // ------------------------------------------------------------------ model
  function automatic int n_patterns(input int pset);
    return ((pset & 1) ? 2 * W : 0) + ((pset & 2) ? 2 * N_BIDIR : 0);
  endfunction

  function automatic logic pat_val(input int pset, input int k, input int p);
    int b, code, i;
    code = p + 1;
    b = (pset & 1) ? 2 * W : 0;
    if ((pset & 1) && k < W) return code[k];
    if ((pset & 1) && k < 2 * W) return ~code[k-W];
    i = k - b;
    if (i < N_BIDIR) return (p == i);
    return (p != i - N_BIDIR);
  endfunction

  // Expected diagnosis of one run.
  logic [N_BIDIR-1:0] x_fail;
  logic [1:0] x_kind[N_BIDIR];
  int x_first, x_count, x_cause;

  task automatic model_diag(input int pset, input logic [N_BIDIR-1:0] mask);
    logic [N_BIDIR-1:0] o, oe, rd, r0, r1;
    x_fail = '0;
    r0 = '0;
    r1 = '0;
    x_first = 1023;
    for (int k = 0; k < n_patterns(pset); k++) begin
      for (int p = 0; p < N_BIDIR; p++) begin
        oe[p] = mask[p];
        o[p]  = mask[p] ? pat_val(pset, k, p) : SAFE_O[p];
      end
      rd = pads_read(o, oe);
      for (int p = 0; p < N_BIDIR; p++)
      if (mask[p]) begin
        if (rd[p] != o[p]) begin
          x_fail[p] = 1'b1;
          if (x_first == 1023) x_first = k;
        end
        if (rd[p]) r1[p] = 1'b1;
        else r0[p] = 1'b1;
      end
    end
    x_count = 0;
    for (int p = 0; p < N_BIDIR; p++) begin
      if (!x_fail[p]) x_kind[p] = 2'd0;
      else if (!r1[p]) x_kind[p] = 2'd1;
      else if (!r0[p]) x_kind[p] = 2'd2;
      else x_kind[p] = 2'd3;
      if (x_fail[p]) x_count++;
    end
    x_cause = (x_count != 0) ? 4 : 0;
  endtask

  task automatic clear_model();
    x_fail = '0;
    for (int p = 0; p < N_BIDIR; p++) x_kind[p] = 2'd0;
  endtask

  // ------------------------------------------------------------------ program
  // Command and data words on the engine's s_cmd (observed inside vox_lbist)
  // against the specification's program; each expected word has a mask of
  // the bits the specification fixes (TDI levels, TMS pattern bits above
  // COUNT and data bits above a SHIFT's last period are left free).
  localparam int NW = (L + 31) / 32;
  logic [31:0] cmd_q[$];
  always @(negedge clk_sys)
    if (u_lbist.u_engine.s_cmd_valid && u_lbist.u_engine.s_cmd_ready && !rst_sys)
      cmd_q.push_back(u_lbist.u_engine.s_cmd_data);

  logic [31:0] xc_word[$];
  logic [31:0] xc_mask[$];

  task automatic xc_push(input logic [31:0] w, input logic [31:0] m);
    xc_word.push_back(w & m);
    xc_mask.push_back(m);
  endtask
  task automatic xc_move(input logic [3:0] target);
    xc_push({4'h2, 24'h0, target}, ~32'h0100_0000);
  endtask
  // SHIFT with EXIT, optional CAPTURE, and its data words.
  task automatic xc_shift(input int n, input bit cap, input logic [NW*32+31:0] data);
    xc_push({4'h3, 10'h0, cap, 1'b1, 16'(n)}, '1);
    for (int i = 0; i < (n + 31) / 32; i++)
      xc_push(data[32*i+:32], (n >= 32 * (i + 1)) ? '1 : (32'hFFFF_FFFF >> (32 - n % 32)));
  endtask

  function automatic logic [NW*32+31:0] cell_vector(input int pset, input int k,
                                                    input logic [N_BIDIR-1:0] mask, input bit safe);
    logic [NW*32+31:0] c;
    c = '0;
    for (int p = 0; p < N_BIDIR; p++) begin
      c[3*p]   = (!safe && mask[p]) ? pat_val(pset, k, p) : SAFE_O[p];
      c[3*p+1] = !safe && mask[p];
    end
    return c;
  endfunction

  task automatic expected_program(input int pset, input logic [N_BIDIR-1:0] mask);
    int np;
    xc_word = {};
    xc_mask = {};
    np = n_patterns(pset);
    xc_push({4'h5, 12'h0, 16'd1}, ~32'h0100_0000);  // TRST N = 1
    xc_move(T_TLR);
    xc_move(T_SHIFT_IR);
    xc_shift(IR_LEN, 1, (NW * 32 + 32)'(IDCODE_OP));
    xc_move(T_SHIFT_DR);
    xc_shift(32, 1, '1);
    xc_move(T_SHIFT_IR);
    xc_shift(IR_LEN, 1, '1);
    xc_move(T_SHIFT_DR);
    xc_shift(8, 1, (NW * 32 + 32)'(8'hA5));
    xc_move(T_SHIFT_IR);
    xc_shift(IR_LEN, 1, (NW * 32 + 32)'(SAMPLE_OP));
    xc_move(T_SHIFT_DR);
    xc_shift(L, 0, cell_vector(pset, 0, mask, 0));
    xc_move(T_SHIFT_IR);
    xc_shift(IR_LEN, 1, (NW * 32 + 32)'(EXTEST_OP));
    for (int sc = 1; sc <= np; sc++) begin
      // TMS 4 periods 1, 1, 0, 0 (Update-xR, Select-DR, Capture-DR, Shift-DR).
      xc_push({4'h1, 7'h0, 5'd4, 16'h0003}, 32'hFEFF_000F);
      xc_shift(L, 1, cell_vector(pset, sc, mask, sc == np));
    end
    xc_move(T_TLR);
  endtask

  int program_words = 0;
  int program_runs = 0;  // runs whose command words were checked
  task automatic check_program();
    bit same;
    same = (cmd_q.size() == xc_word.size());
    for (int i = 0; i < cmd_q.size() && i < xc_word.size(); i++)
      if ((cmd_q[i] & xc_mask[i]) != xc_word[i]) begin
        if (same)
          fail(
              $sformatf(
              "s_cmd word %0d: %08h, expected %08h (mask %08h)", i, cmd_q[i], xc_word[i], xc_mask[i]
              ));
        same = 0;
      end
    if (cmd_q.size() != xc_word.size())
      fail($sformatf("s_cmd: %0d words, expected %0d", cmd_q.size(), xc_word.size()));
    program_words += cmd_q.size();
    program_runs++;
  endtask

  // ------------------------------------------------------------------ drivers
  task automatic send_cfg(input logic [31:0] word);
    int waited = 0;
    @(negedge clk_sys);
    s_cfg_valid = 1'b1;
    s_cfg_data  = word;
    while (!s_cfg_ready) begin
      @(negedge clk_sys);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("s_cfg_ready stuck low for word %08h", word));
        break;
      end
    end
    @(negedge clk_sys);
    s_cfg_valid = 1'b0;
  endtask

  // Next config record (types 5 .. 7).
  task automatic next_cfg_rec(output logic [31:0] rec);
    int waited = 0;
    while (cfg_q.size() == 0 && waited < 20000) begin
      @(negedge clk_sys);
      waited++;
    end
    if (cfg_q.size() == 0) begin
      fail("no config record");
      rec = '1;
    end else rec = cfg_q.pop_front();
  endtask

  task automatic read_field(input logic [7:0] index, output logic [19:0] value);
    logic [31:0] rec;
    send_cfg({index, 24'h0});
    next_cfg_rec(rec);
    if (rec[31:28] != 4'h7 || rec[26:20] != index[6:0] || rec[27])
      fail($sformatf("READ %02h: record %08h", index, rec));
    value = rec[19:0];
  endtask

  // A word that must be refused with the given code.
  task automatic expect_refused(input logic [31:0] word, input int code);
    logic [31:0] rec;
    send_cfg(word);
    next_cfg_rec(rec);
    if (rec[31:28] != 4'h6 || rec[26:20] != word[30:24] || rec[19:0] != code)
      fail($sformatf("word %08h: record %08h, expected CFG_ERROR code %0d", word, rec, code));
  endtask

  task automatic commit_expect_ok();
    logic [31:0] rec;
    send_cfg({8'h40, 24'h0});
    next_cfg_rec(rec);
    if (rec[31:28] != 4'h5) fail($sformatf("COMMIT: record %08h", rec));
  endtask

  task automatic configure(input int pset, input logic [N_BIDIR-1:0] mask, input int half);
    logic [N_BIDIR+15:0] m;
    m = {16'h0, mask};
    for (int b = 0; b < NB; b++) send_cfg({8'h00 + 8'(b), 8'h0, m[16*b+:16]});
    send_cfg({8'h10, 8'h0, 16'(half)});
    send_cfg({8'h12, 22'h0, 2'(pset)});
    commit_expect_ok();
  endtask

  task automatic scan_cfg(input logic [31:0] word);
    @(negedge clk_sys);
    scan_cfg_valid = 1'b1;
    scan_cfg_data  = word;
    while (!scan_cfg_ready) @(negedge clk_sys);
    @(negedge clk_sys);
    scan_cfg_valid = 1'b0;
  endtask

  // External TAP: one TCK period, TMS/TDI set while TCK is low.
  task automatic ext_clock(input logic tms, input logic tdi);
    ext_tms = tms;
    ext_tdi = tdi;
    #EXT_HALF ext_tck = 1'b1;
    #EXT_HALF ext_tck = 1'b0;
  endtask

  // IDCODE read through the external TAP pins; returns the word.
  task automatic ext_idcode_read(output logic [31:0] id, output bit oe_ok);
    ext_tck = 1'b0;
    #EXT_HALF;
    oe_ok = 1'b1;
    for (int i = 0; i < 6; i++) ext_clock(1'b1, 1'b1);
    ext_clock(1'b0, 1'b1);  // Run-Test/Idle
    ext_clock(1'b1, 1'b1);  // Select-DR
    ext_clock(1'b0, 1'b1);  // Capture-DR
    ext_clock(1'b0, 1'b1);  // Shift-DR (captured)
    for (int i = 0; i < 32; i++) begin
      // TDO changes on the falling edge just sent: sample a little later.
      #2;
      id[i] = ext_tdo;
      if (ext_tdo_oe !== 1'b1) oe_ok = 1'b0;
      ext_clock(i == 31, 1'b1);
    end
    for (int i = 0; i < 6; i++) ext_clock(1'b1, 1'b1);
  endtask

  int ext_reads = 0;
  task automatic check_ext_idcode(input string when);
    logic [31:0] id;
    bit oe_ok;
    ext_idcode_read(id, oe_ok);
    ext_reads++;
    if (id !== IDCODE || !oe_ok)
      fail($sformatf(
           "external IDCODE read %s: %08h (tdo_oe %0d), expected %08h", when, id, oe_ok, IDCODE));
  endtask

  // Random external activity while a run is in progress (must be ignored):
  // random TMS and TDI for the first 4000 cycles (the takeover and the test),
  // then TCK still running with TMS 1, so that a tester that keeps the TAP in
  // Test-Logic-Reset finds it there after the hand-back.
  bit bg_stop = 1'b0;
  task automatic ext_background(input int delay);
    int tms_random_end;
    repeat (delay) @(negedge clk_sys);
    tms_random_end = cycles + 4000;
    while (!bg_stop) begin
      int h;
      h = ($urandom_range(3) == 0) ? $urandom_range(400, 100) : $urandom_range(60, 20);
      ext_tms = (cycles < tms_random_end) ? 1'($urandom_range(1)) : 1'b1;
      ext_tdi = $urandom_range(1);
      #h ext_tck = 1'b1;
      #h ext_tck = 1'b0;
    end
  endtask

  // Level of the external TCK at the start edge and at hand-back.
  int ext_mode = 0;  // 0 stopped low, 1 stopped high, 2 running (random)
  task automatic set_ext_idle(input int mode);
    ext_mode = mode;
    ext_tck  = (mode == 1);
    ext_tms  = 1'b1;
  endtask

  // ------------------------------------------------------------------ one run
  int start_edge, done_edge;
  int run_len;
  int n_runs = 0;

  // Wait for lbist_done (or give up after limit cycles).
  task automatic wait_done(input int limit);
    int waited = 0;
    while (!lbist_done && waited < limit) begin
      @(negedge clk_sys);
      waited++;
    end
    if (!lbist_done) fail("run did not end");
    done_edge = cycles;
  endtask

  task automatic start_run();
    @(negedge clk_sys);
    s_cfg_valid = 1'b1;
    s_cfg_data  = {8'h42, 24'h0};
    while (!s_cfg_ready) @(negedge clk_sys);
    start_edge = cycles + 2;  // handshake at the next edge, applied one later
    @(negedge clk_sys);
    s_cfg_valid = 1'b0;
    @(negedge clk_sys);
    if (!lbist_busy || lbist_done) fail("START did not start a run");
  endtask

  // Wait for the SUMMARY record; returns the records of the run.
  task automatic collect_results(output logic [31:0] recs[$]);
    int waited = 0;
    bit got = 1'b0;
    recs = {};
    while (!got && waited < 50000) begin
      @(negedge clk_sys);
      waited++;
      while (res_q.size() != 0) begin
        logic [31:0] r;
        r = res_q.pop_front();
        recs.push_back(r);
        if (r[31:28] == 4'h2) got = 1'b1;
      end
    end
    if (!got) fail("no SUMMARY record");
  endtask

  // Records and READs of a finished run against the expected results.
  task automatic check_results(input int cause, input int first, input int count,
                               input bit check_id, input bit check_kinds);
    logic [31:0] recs[$];
    logic [31:0] exp[$];
    logic [19:0] v;
    bit pass;
    pass = (cause == 0);
    collect_results(recs);
    exp.push_back({4'h4, 1'b0, 7'h0, 20'd2});
    if (check_kinds)
      for (int p = 0; p < N_BIDIR; p++)
        if (x_fail[p]) exp.push_back({4'h1, 1'b0, 5'h0, x_kind[p], 12'h0, 8'(p)});
    exp.push_back({4'h2, 1'b0, 2'b0, pass, 4'(cause), 1'b0, 9'(count), 10'(first)});
    if (!check_kinds) begin
      // Only START and the SUMMARY's cause and pass (first failing pattern and
      // count are not predicted when pins go safe in mid-run).
      if (recs.size() < 2 || recs[0] != exp[0] ||
          recs[recs.size()-1][31:20] != exp[exp.size()-1][31:20])
        fail($sformatf("records: %p, expected START .. %08h", recs, exp[exp.size()-1]));
    end else begin
      bit same;
      same = (recs.size() == exp.size());
      for (int i = 0; same && i < recs.size(); i++) same = (recs[i] == exp[i]);
      if (!same) fail($sformatf("records %p, expected %p", recs, exp));
    end
    if (lbist_pass !== pass || lbist_done !== 1'b1 || lbist_busy !== 1'b0)
      fail($sformatf(
           "levels busy %0d done %0d pass %0d, expected pass %0d",
           lbist_busy,
           lbist_done,
           lbist_pass,
           pass
           ));
    read_field(8'h9A, v);
    if (v[3:0] != 4'(cause) || (first >= 0 && v[13:4] != 10'(first)) || v[19:14] != 0)
      fail($sformatf("RESULT %05h, expected cause %0d first %0d", v, cause, first));
    read_field(8'h9B, v);
    if (count >= 0 && v != count) fail($sformatf("fail count READ %0d, expected %0d", v, count));
    if (check_id) begin
      logic [19:0] lo, hi;
      read_field(8'h9D, lo);
      read_field(8'h9E, hi);
      if ({hi[15:0], lo[15:0]} != IDCODE)
        fail($sformatf("captured IDCODE %04h%04h, expected %08h", hi[15:0], lo[15:0], IDCODE));
      read_field(8'h9F, v);
      if (v != 20'({{(IR_LEN - 2) {1'b0}}, 2'b01})) fail($sformatf("first Capture-IR %05h", v));
    end
    if (check_kinds)
      for (int b = 0; b < NB; b++)
        for (int h = 0; h < 2; h++) begin
          logic [15:0] e;
          e = '0;
          for (int i = 0; i < 8; i++)
          if (16 * b + 8 * h + i < N_BIDIR) e[2*i+:2] = x_kind[16*b+8*h+i];
          read_field(8'hA0 + 8'(2 * b + h), v);
          if (v != {4'h0, e})
            fail($sformatf("kinds READ %02h: %05h, expected %04h", 8'hA0 + 2 * b + h, v, e));
        end
    read_field(8'h9C, v);
    run_len = done_edge - start_edge;
    if (int'(v) < run_len - 1 || int'(v) > run_len + 1)
      fail($sformatf("run cycles READ %0d, measured %0d", v, run_len));
  endtask

  // After a run: selector back to EXT, target in Test-Logic-Reset, pins with the core.
  task automatic check_handed_back();
    logic [19:0] v;
    int tries = 0;
    do begin
      read_field(8'h98, v);
      tries++;
    end while ((v[3] || v[5]) && tries < 50);
    if (v[3]) fail("STATUS: selector still owns the target");
    if (v[0]) fail("STATUS: busy after the run");
    if (tap != T_TLR) fail($sformatf("target TAP in state %h after the run", tap));
    if (pad_o !== core_o || pad_oe !== core_oe) fail("pins not with the core after the run");
  endtask

  task automatic set_core(input logic [N_BIDIR-1:0] mask);
    for (int p = 0; p < N_BIDIR; p++) begin
      core_o[p]  = mask[p] ? 1'($urandom_range(1)) : SAFE_O[p];
      core_oe[p] = mask[p] ? 1'($urandom_range(1)) : 1'b0;
    end
  endtask

  function automatic logic [N_BIDIR-1:0] rand_mask(input int pct);
    logic [N_BIDIR-1:0] m;
    for (int p = 0; p < N_BIDIR; p++) m[p] = ($urandom_range(99) < pct);
    return m;
  endfunction

  // A full run with the current fault, checked against the model.
  // mode: external TCK stopped low (0), stopped high (1) or running (2) from
  // bg_delay cycles after the START word.
  int bg_delay = 100;
  task automatic full_run(input int pset, input logic [N_BIDIR-1:0] mask, input int mode,
                          input bit bg);
    model_diag(pset, mask);
    configure(pset, mask, 4);
    set_core(mask);
    set_ext_idle(mode == 2 ? 0 : mode);
    run_mask = mask;
    @(negedge clk_sys);
    mask_check_en = 1'b1;
    expected_program(pset, mask);
    cmd_q = {};
    low_clear = 1'b1;
    @(negedge clk_sys);
    low_clear = 1'b0;
    start_run();
    if (bg || mode == 2) begin
      bg_stop = 1'b0;
      fork
        ext_background(bg_delay);
        begin
          wait_done(400000);
          bg_stop = 1'b1;
        end
      join
      set_ext_idle($urandom_range(1));
    end else wait_done(400000);
    mask_check_en = 1'b0;
    n_runs++;
    check_program();
    check_results(x_cause, x_first, x_count, 1'b1, 1'b1);
    if (max_low_extest > 3 * 4)
      fail($sformatf("tgt_tck low %0d cycles under EXTEST (H + one period is 12)", max_low_extest));
    check_handed_back();
  endtask

  // ------------------------------------------------------------------ scenarios
  task automatic power_up();
    // Both resets with the external TCK running (TMS 1): the target's record
    // FIFO write side is reset through its TCK-domain reset synchronizer, and
    // the clock switch's clock-side flops settle on the falling edges.
    rst_sys = 1'b1;
    ext_trst_n = 1'b0;
    repeat (3) @(negedge clk_sys);
    for (int i = 0; i < 8; i++) ext_clock(1'b1, 1'b1);
    por_tck_direct = 1'b0;
    ext_trst_n = 1'b1;
    repeat (20) @(negedge clk_sys);
    rst_sys = 1'b0;
    repeat (40) @(negedge clk_sys);
    if (lbist_busy || lbist_done || lbist_pass) fail("levels not 0 after rst_sys");
  endtask

  task automatic t_pass();
    logic [N_BIDIR-1:0] all = '1;
    check_ext_idcode("before the first run");
    // Cycle budget: counting set, every pin driven, external TCK stopped low.
    f_kind = F_NONE;
    full_run(1, all, 0, 1'b0);
    $display("FIGURE top_lbist_cycles_counting_set value=%0d target=<%0d (start edge to done)",
             run_len, BUDGET_CYCLES);
    if (run_len >= BUDGET_CYCLES) fail($sformatf("run took %0d cycles", run_len));
    $display("FIGURE top_lbist_max_tck_low_under_extest value=%0d cycles target=<=12 (3H)",
             max_low_extest);
    check_ext_idcode("after the first run");
    // Masks none, all, random; every pattern set; external TCK stopped high,
    // low or running; back-pressure on the records.
    for (int i = 0; i < 6; i++) begin
      logic [N_BIDIR-1:0] m;
      int pset;
      m = (i == 0) ? '0 : (i == 1) ? '1 : rand_mask(60);
      pset = (i < 3) ? i + 1 : $urandom_range(3, 1);
      bp_pct = (i % 2) ? 50 : 0;
      full_run(pset, m, i % 3, (i % 3) == 2);
      if (lbist_pass !== 1'b1) fail($sformatf("fault-free run %0d did not pass", i));
      check_ext_idcode("between runs");
    end
    bp_pct = 0;
  endtask

  // External TCK at the take and the hand-back: stopped high or low for a
  // random time, or starting to run (random TMS) a random number of cycles
  // after the START word, including right at the take.
  task automatic t_extclk();
    logic [N_BIDIR-1:0] all = '1;
    for (int i = 0; i < 24; i++) begin
      int mode;
      mode = $urandom_range(2);
      bg_delay = $urandom_range(40);
      if ($urandom_range(1)) set_ext_idle($urandom_range(1));
      repeat ($urandom_range(60)) @(negedge clk_sys);
      full_run(1, (i % 2) ? all : rand_mask(50), mode, mode == 2);
      if (lbist_pass !== 1'b1) fail($sformatf("run %0d did not pass", i));
      if (i % 6 == 5) check_ext_idcode("between the external-clock runs");
    end
    bg_delay = 100;
  endtask

  // ext_trst_n held low at the start stalls the takeover (target held in
  // reset, no EXTEST) until released; ext_trst_n pulses while the run owns
  // the target are ignored.
  task automatic t_trst();
    logic [N_BIDIR-1:0] all = '1;
    for (int i = 0; i < 4; i++) begin
      int ext0;
      logic [19:0] v;
      f_kind = F_NONE;
      model_diag(1, all);
      configure(1, all, 4);
      set_core(all);
      @(negedge clk_sys);
      ext_trst_n = 1'b0;
      ext0 = extest_cycles;
      start_run();
      repeat ($urandom_range(3000, 500)) @(negedge clk_sys);
      if (!lbist_busy || lbist_done) fail("run went on with ext_trst_n held low");
      if (extest_cycles != ext0) fail("EXTEST reached with ext_trst_n held low");
      if (tap != T_TLR) fail("target not in Test-Logic-Reset with ext_trst_n held low");
      read_field(8'h98, v);
      if (!v[3] || !v[0]) fail($sformatf("STATUS %05h with the takeover stalled", v));
      ext_trst_n = 1'b1;
      wait_done(400000);
      check_results(0, 1023, 0, 1'b1, 1'b1);
      check_handed_back();
    end
    for (int i = 0; i < 3; i++) begin
      model_diag(1, all);
      configure(1, all, 4);
      set_core(all);
      start_run();
      wait (extest_on);
      for (int j = 0; j < 3; j++) begin
        repeat ($urandom_range(800, 20)) @(negedge clk_sys);
        ext_trst_n = 1'b0;
        repeat ($urandom_range(20, 2)) @(negedge clk_sys);
        ext_trst_n = 1'b1;
      end
      wait_done(400000);
      check_results(0, 1023, 0, 1'b1, 1'b1);
      check_handed_back();
    end
    check_ext_idcode("after the ext_trst_n runs");
  endtask

  task automatic pick_fault(input int kind, input bit adjacent);
    f_kind = kind;
    f_a = $urandom_range(N_BIDIR - 1);
    if (adjacent) f_b = (f_a == N_BIDIR - 1) ? f_a - 1 : f_a + 1;
    else begin
      do f_b = $urandom_range(N_BIDIR - 1); while (f_b == f_a || f_b == f_a + 1 || f_b == f_a - 1);
    end
  endtask

  task automatic t_faults();
    int kinds_run = 0;
    for (int kind = F_DRV_SA0; kind <= F_OR; kind++)
      for (int v = 0; v < 3; v++) begin
        logic [N_BIDIR-1:0] m;
        int pset;
        pick_fault(kind, v == 0);
        // Mask: all, then random (a short to an undriven pin, a fault outside the mask).
        m = (v == 2) ? rand_mask(70) : '1;
        pset = (v == 0) ? 1 : (v == 1) ? 3 : $urandom_range(3, 1);
        bp_pct = (v == 2) ? 30 : 0;
        pull = rand_mask(50);
        full_run(pset, m, $urandom_range(1), 1'b0);
        if (x_cause == 4) kinds_run++;
      end
    f_kind = F_NONE;
    bp_pct = 0;
    check_ext_idcode("after the fault runs");
    $display("FIGURE top_lbist_fault_runs_as_model value=%0d runs (%0d with pin fails) target=all",
             n_runs, kinds_run);
  endtask

  // Chain faults: TDO stuck from the start (Capture-IR), from the IDCODE
  // scan and from the BYPASS scan; the program stops, no EXTEST update.
  task automatic chain_run(input int stuck, input int from, input int cause);
    logic [N_BIDIR-1:0] all = '1;
    int ext0;
    configure(1, all, 4);
    set_core(all);
    @(negedge clk_sys);
    set_ext_idle($urandom_range(1));
    tdo_fault_from = from;
    cap_dr_base = cap_dr_count;
    tdo_fault = stuck;
    ext0 = extest_cycles;
    core_check_en = 1'b1;
    start_run();
    wait_done(400000);
    core_check_en = 1'b0;
    tdo_fault = 0;
    clear_model();
    check_results(cause, 1023, 0, 1'b0, 1'b1);
    if (extest_cycles != ext0) fail("EXTEST reached the target's IR after a chain fault");
    check_handed_back();
  endtask

  task automatic t_chain();
    for (int stuck = 1; stuck <= 2; stuck++) begin
      chain_run(stuck, 0, 1);
      chain_run(stuck, 1, 2);
      chain_run(stuck, 2, 3);
    end
    check_ext_idcode("after the chain faults");
  endtask

  // vox_lbist expecting another IDCODE than the target's (badid set).
  task automatic t_badid();
    chain_run(0, 0, 2);
    check_ext_idcode("after the IDCODE mismatch");
  endtask

  // ABORT at random points of the run.
  task automatic t_abort();
    logic [N_BIDIR-1:0] all = '1;
    expect_refused({8'h43, 24'h0}, 7);
    for (int i = 0; i < 8; i++) begin
      int delay;
      logic [31:0] rec;
      delay = (i == 0) ? 0 : $urandom_range(5200, 1);
      configure(1, all, 4);
      set_core(all);
      @(negedge clk_sys);
      set_ext_idle($urandom_range(1));
      run_mask = all;
      start_run();
      if (i == 1) begin
        expect_refused({8'h42, 24'h0}, 6);
        expect_refused({8'h40, 24'h0}, 4);
      end
      while (cycles < start_edge + delay) @(negedge clk_sys);
      if (lbist_busy) begin
        send_cfg({8'h43, 24'h0});
        wait_done(400000);
        clear_model();
        check_results(6, 1023, 0, 1'b0, 1'b1);
      end else begin
        fail($sformatf("run ended before the ABORT at %0d", delay));
        wait_done(400000);
      end
      check_handed_back();
      check_ext_idcode("after an ABORT");
    end
  endtask

  // rst_sys at random points of a run: target reset, selector EXT, no SUMMARY.
  task automatic t_reset();
    logic [N_BIDIR-1:0] all = '1;
    for (int i = 0; i < 8; i++) begin
      int delay, len;
      logic [19:0] v;
      delay = $urandom_range(5600, 1);
      len   = $urandom_range(12, 4);
      configure(1, all, 4);
      set_core(all);
      @(negedge clk_sys);
      set_ext_idle($urandom_range(1));
      start_run();
      while (cycles < start_edge + delay) @(negedge clk_sys);
      rst_sys = 1'b1;
      repeat (len) @(negedge clk_sys);
      rst_sys = 1'b0;
      res_q   = {};
      cfg_q   = {};
      repeat (30) @(negedge clk_sys);
      if (tap != T_TLR) fail($sformatf("target TAP in %h after rst_sys at %0d", tap, delay));
      if (pad_o !== core_o || pad_oe !== core_oe) fail("pins not with the core after rst_sys");
      if (lbist_busy || lbist_done) fail("busy or done after rst_sys");
      repeat (2000) @(negedge clk_sys);
      if (res_q.size() != 0) fail($sformatf("records after rst_sys: %p", res_q));
      read_field(8'h9A, v);
      if (v[13:0] != {10'd1023, 4'd0}) fail($sformatf("RESULT after rst_sys %05h", v));
      check_ext_idcode("after rst_sys");
    end
    // A full run after the resets.
    full_run(1, all, 0, 1'b0);
    if (lbist_pass !== 1'b1) fail("run after rst_sys did not pass");
  endtask

  // Target guard trip: vox_scan's threshold at its minimum and a TCK period
  // above it (HALF 40), then a guard level forced during PATTERNS.
  task automatic t_guard();
    logic [N_BIDIR-1:0] all = '1;
    int trip_edge, tlr_edge;
    scan_cfg({8'h20, 24'd64});
    scan_cfg({8'h40, 24'h0});
    repeat (10) @(negedge clk_sys);
    configure(1, all, 40);
    set_core(all);
    @(negedge clk_sys);
    run_mask = all;
    mask_check_en = 1'b1;
    start_run();
    trip_edge = -1;
    tlr_edge  = -1;
    while (!lbist_done && cycles < start_edge + 400000) begin
      @(negedge clk_sys);
      if (trip_edge < 0 && scan_guard) trip_edge = cycles;
      if (trip_edge >= 0 && tlr_edge < 0 && tap == T_TLR) tlr_edge = cycles;
    end
    done_edge = cycles;
    mask_check_en = 1'b0;
    clear_model();
    check_results(5, -1, -1, 1'b0, 1'b0);
    if (trip_edge < 0) fail("the target's guard did not trip at HALF 40 and threshold 64");
    else
      $display(
          "FIGURE top_lbist_guard_trip_to_tlr value=%0d cycles target=<=%0d",
          tlr_edge - trip_edge,
          (L + 20) * 80 + 100
      );
    if (tlr_edge < 0 || tlr_edge - trip_edge > (L + 20) * 80 + 100)
      fail("Test-Logic-Reset not reached soon after the trip");
    check_handed_back();
    if (scan_guard) fail("target guard still tripped after the run");
    scan_cfg({8'h20, 24'(STALL_CYCLES)});
    scan_cfg({8'h40, 24'h0});
    // Forced guard level during PATTERNS.
    for (int i = 0; i < 3; i++) begin
      int d;
      configure(1, all, 4);
      set_core(all);
      @(negedge clk_sys);
      start_run();
      wait (extest_on);
      d = $urandom_range(3000);
      repeat (d) @(negedge clk_sys);
      guard_force = 1'b1;
      wait_done(400000);
      guard_force = 1'b0;
      clear_model();
      check_results(5, 1023, 0, 1'b1, 1'b1);
      check_handed_back();
    end
    check_ext_idcode("after the guard runs");
  endtask

  // ------------------------------------------------------------------ stop timing
  // Pins while a run may own them: with the target's pins test-owned (EXTEST
  // in the tracker's IR, its TAP not in Test-Logic-Reset) a pin outside the
  // run's drive mask has its control cell 0 (pad_oe 0) and its output cell
  // SAFE_O; otherwise every pin is the core's. Sampled at every clk_sys cycle
  // (the pads move only at engine TCK edges, which are clk_sys edges).
  bit own_check_en = 1'b0;
  int own_violations = 0;
  bit own_capture = 1'b0;  // own_first_oe takes the next violation's pad_oe
  logic [N_BIDIR-1:0] own_first_oe = '0;
  always @(negedge clk_sys)
    if (own_check_en) begin
      logic [N_BIDIR-1:0] bad;
      if (extest_on) bad = ~run_mask & (pad_oe | (pad_o ^ SAFE_O));
      else bad = (pad_oe ^ core_oe) | (pad_o ^ core_o);
      if (bad != '0) begin
        if (own_capture) own_first_oe = pad_oe;
        own_capture = 1'b0;
        own_violations++;
      end
    end

  // Scan-entry TMS words of PATTERNS on the engine's s_cmd, to place the
  // sweeps: the edge from which each is offered, the edge of its s_cmd
  // handshake (into the engine's input register, where it waits while the
  // last SHIFT runs) and that of the command word behind it (edge n:
  // cycles reads n at the falling edge after it). Data words are told from
  // command words by the SHIFT bit counts.
  int se_offer[$];
  int se_take[$];
  int se_next_take[$];
  int se_data_left = 0;
  bit se_waiting = 1'b0;
  bit se_after = 1'b0;
  task automatic se_clear();
    se_offer = {};
    se_take = {};
    se_next_take = {};
    se_data_left = 0;
    se_waiting = 1'b0;
    se_after = 1'b0;
  endtask
  always @(negedge clk_sys)
    if (!rst_sys && u_lbist.u_engine.s_cmd_valid) begin
      logic [31:0] w;
      w = u_lbist.u_engine.s_cmd_data;
      if (se_data_left == 0 && w[31:28] == 4'h1 && !se_waiting) begin
        se_offer.push_back(cycles);
        se_waiting = 1'b1;
      end
      if (u_lbist.u_engine.s_cmd_ready) begin
        if (se_data_left != 0) se_data_left--;
        else begin
          if (se_after) begin
            se_next_take.push_back(cycles + 1);
            se_after = 1'b0;
          end
          if (se_waiting) begin
            se_take.push_back(cycles + 1);
            se_waiting = 1'b0;
            se_after   = 1'b1;
          end
          if (w[31:28] == 4'h3) se_data_left = (int'(w[15:0]) + 31) / 32;
        end
      end
    end

  // The edge that raised lbist_done last.
  int   done_rise = -1;
  logic done_prev = 1'b0;
  always @(negedge clk_sys) begin
    if (lbist_done && !done_prev) done_rise <= cycles;
    done_prev <= lbist_done;
  end

  // An ABORT word that applies at edge e (its handshake at e - 1), or, with
  // guard, the forced guard level raised in the same cycle.
  task automatic stop_at(input int e, input bit guard);
    while (cycles < e - 2) @(negedge clk_sys);
    if (cycles != e - 2) begin
      fail($sformatf("stop for edge %0d placed too late (edge %0d)", e, cycles));
      return;
    end
    if (guard) begin
      guard_force = 1'b1;
      return;
    end
    if (!s_cfg_ready) fail("s_cfg_ready low for the ABORT word");
    s_cfg_valid = 1'b1;
    s_cfg_data  = {8'h43, 24'h0};
    @(negedge clk_sys);
    s_cfg_valid = 1'b0;
  endtask

  // One run with the active drive mask run_mask and the core enabling every
  // pin, stopped by an ABORT (or a forced guard level) applied rel edges after
  // the start edge; returns whether a pin moved against the rule above.
  int ref_offer[$];
  int ref_take [$];
  int ref_next [$];
  task automatic masked_stop_run(input int rel, input bit guard, input int scan, output bit moved);
    int v0;
    core_o  = N_BIDIR'($urandom);
    core_oe = '1;
    @(negedge clk_sys);
    se_clear();
    cmd_q = {};
    v0 = own_violations;
    own_capture = 1'b1;
    own_check_en = 1'b1;
    start_run();
    stop_at(start_edge + rel, guard);
    wait_done(400000);
    own_check_en = 1'b0;
    guard_force  = 1'b0;
    @(negedge clk_sys);
    moved = (own_violations != v0);
    n_runs++;
    // The run as the reference up to the stop: the scan's TMS word offered
    // at the same edge when it came before the stop.
    if (scan > 0 && ref_offer[scan-1] < rel && (se_offer.size() < scan ||
                                                se_offer[scan-1] - start_edge != ref_offer[scan-1]))
      fail($sformatf(
           "stop at +%0d: scan %0d's TMS word not offered at +%0d as in the reference",
           rel,
           scan,
           ref_offer[scan-1]
           ));
    // The captured IDCODE only for a stop in PATTERNS (the scan sweeps).
    clear_model();
    check_results(guard ? 5 : 6, 1023, 0, scan > 0, 1'b1);
    check_handed_back();
  endtask

  // Drive mask 0x0001 with the core enabling every pin; an ABORT (abort_mask)
  // or a forced guard level (guard_mask) swept across PATTERNS scan entries:
  // from before the scan's TMS word is offered to after the command word
  // behind it is accepted. The TMS word waits for the input register while the
  // last SHIFT's last data word is there (offered), then in the engine while
  // that SHIFT runs (held). A real target trip cannot be placed at these
  // points (vox_scan trips only on a TCK stall, which HALF 4 never has), and
  // once tripped its override holds the safe set until Test-Logic-Reset: the
  // forced level stands for the trip as the sequencer sees it.
  localparam int SWEEP_MARGIN = 12;
  logic [N_BIDIR-1:0] sweep_mask;
  int sweep_done_rel;

  // Reference run, no stop: the model's program and results; the scan-entry
  // edges relative to the start edge.
  task automatic mask_reference();
    int np;
    np = n_patterns(1);
    sweep_mask = N_BIDIR'(1);
    f_kind = F_NONE;
    configure(1, sweep_mask, 4);
    set_ext_idle(0);
    run_mask = sweep_mask;
    core_o   = N_BIDIR'($urandom);
    core_oe  = '1;
    model_diag(1, sweep_mask);
    expected_program(1, sweep_mask);
    @(negedge clk_sys);
    cmd_q = {};
    se_clear();
    own_check_en = 1'b1;
    start_run();
    wait_done(400000);
    own_check_en = 1'b0;
    n_runs++;
    check_program();
    check_results(x_cause, x_first, x_count, 1'b1, 1'b1);
    check_handed_back();
    if (own_violations != 0) fail("pins moved against the drive mask in the run without a stop");
    sweep_done_rel = done_edge - start_edge;
    ref_offer = {};
    ref_take = {};
    ref_next = {};
    if (se_offer.size() != np || se_take.size() != np || se_next_take.size() != np)
      fail($sformatf(
           "reference run: %0d/%0d/%0d scan entries, expected %0d",
           se_offer.size(),
           se_take.size(),
           se_next_take.size(),
           np
           ));
    else
      for (int i = 0; i < np; i++) begin
        ref_offer.push_back(se_offer[i] - start_edge);
        ref_take.push_back(se_take[i] - start_edge);
        ref_next.push_back(se_next_take[i] - start_edge);
      end
  endtask

  // Stops at every edge within SWEEP_MARGIN of the scan's three entry edges
  // and at every step-th edge between them.
  task automatic sweep_scan(input int s, input bit guard, input int step);
    int lo, hi, n_points, n_moved, n_offered, n_held, first_moved, last_moved;
    if (ref_offer.size() < s) return;
    lo = ref_offer[s-1] - SWEEP_MARGIN;
    hi = ref_next[s-1] + SWEEP_MARGIN;
    n_points = 0;
    n_moved = 0;
    n_offered = 0;
    n_held = 0;
    first_moved = -1;
    last_moved = -1;
    for (int rel = lo; rel <= hi; rel++) begin
      bit moved;
      int near;
      near = (rel - ref_offer[s-1] <= SWEEP_MARGIN && ref_offer[s-1] - rel <= SWEEP_MARGIN) ||
          (rel - ref_take[s-1] <= SWEEP_MARGIN && ref_take[s-1] - rel <= SWEEP_MARGIN) ||
          (rel - ref_next[s-1] <= SWEEP_MARGIN && ref_next[s-1] - rel <= SWEEP_MARGIN);
      if (near || (rel - lo) % step == 0) begin
        masked_stop_run(rel, guard, s, moved);
        n_points++;
        if (rel > ref_offer[s-1] && rel <= ref_take[s-1]) n_offered++;
        if (rel > ref_take[s-1] && rel <= ref_next[s-1]) n_held++;
        if (moved) begin
          n_moved++;
          if (first_moved < 0) first_moved = rel;
          last_moved = rel;
          if (n_moved == 1)
            fail($sformatf(
                 "%s at +%0d (scan %0d): pins outside mask %h moved while test-owned (pad_oe %h)",
                 guard ? "guard level" : "ABORT",
                 rel,
                 s,
                 sweep_mask,
                 own_first_oe
                 ));
        end
      end
    end
    $display(
        "%s sweep, scan %0d: TMS word offered +%0d, accepted +%0d, SHIFT word accepted +%0d; %s",
        guard ? "guard level" : "ABORT", s, ref_offer[s-1], ref_take[s-1], ref_next[s-1],
        $sformatf("%0d points in %0d..%0d, step %0d (%0d offered, %0d held), %0d moved (%0d..%0d)",
                  n_points, lo, hi, step, n_offered, n_held, n_moved, first_moved, last_moved));
    if (n_offered == 0 || n_held == 0)
      fail($sformatf("scan %0d: no point with the TMS word offered or held", s));
  endtask

  task automatic t_abort_mask();
    int np, step, n_points, n_moved;
    np = n_patterns(1);
    mask_reference();
    sweep_scan(1, 1'b0, 1);
    sweep_scan(2, 1'b0, 1);
    sweep_scan(np, 1'b0, 6);
    sweep_scan($urandom_range(np - 1, 3), 1'b0, 6);
    // Coarse ABORT sweep from the TAKE phase to the last edges of the run.
    step = 53 + $urandom_range(8);
    n_moved = 0;
    n_points = 0;
    for (int rel = 2 + $urandom_range(step - 1); rel < sweep_done_rel - 2; rel += step) begin
      bit moved;
      masked_stop_run(rel, 1'b0, 0, moved);
      n_points++;
      if (moved) begin
        n_moved++;
        if (n_moved == 1)
          fail($sformatf(
               "ABORT at +%0d: pins outside mask %h moved while test-owned (pad_oe %h)",
               rel,
               sweep_mask,
               own_first_oe
               ));
      end
    end
    $display("ABORT coarse sweep: %0d points, step %0d, %0d with pins moved", n_points, step,
             n_moved);
    check_ext_idcode("after the drive-mask ABORTs");
  endtask

  task automatic t_guard_mask();
    int np;
    np = n_patterns(1);
    mask_reference();
    sweep_scan(1, 1'b1, 1);
    sweep_scan(2, 1'b1, 2);
    sweep_scan(np, 1'b1, 6);
    sweep_scan($urandom_range(np - 1, 3), 1'b1, 6);
    check_ext_idcode("after the drive-mask guard levels");
  endtask

  // External TAP: IR loaded with op, TAP left in Run-Test/Idle, TCK low.
  task automatic ext_load_ir(input logic [IR_LEN-1:0] op);
    ext_tck = 1'b0;
    #EXT_HALF;
    for (int i = 0; i < 6; i++) ext_clock(1'b1, 1'b1);  // Test-Logic-Reset
    ext_clock(1'b0, 1'b1);  // Run-Test/Idle
    ext_clock(1'b1, 1'b1);  // Select-DR
    ext_clock(1'b1, 1'b1);  // Select-IR
    ext_clock(1'b0, 1'b1);  // Capture-IR
    ext_clock(1'b0, 1'b1);  // Shift-IR
    for (int i = 0; i < IR_LEN; i++) ext_clock(i == IR_LEN - 1, op[i]);  // last: Exit1-IR
    ext_clock(1'b1, 1'b1);  // Update-IR
    ext_clock(1'b0, 1'b1);  // Run-Test/Idle
  endtask

  // A guard trip left from before the run. drop < 0: the target's own trip
  // (EXTEST loaded through the external TAP, TCK stopped past the threshold,
  // not released); drop >= 0: a forced level that drops drop cycles after
  // tgt_trst_n falls. The RESET phase's TRST releases it: a full run that
  // passes, as the model.
  task automatic stale_run(input int drop);
    logic [N_BIDIR-1:0] all;
    int trst_edge, low_edge;
    all = '1;
    f_kind = F_NONE;
    model_diag(1, all);
    configure(1, all, 4);
    set_core(all);
    if (drop < 0) begin
      scan_cfg({8'h20, 24'd64});
      scan_cfg({8'h40, 24'h0});
      repeat (10) @(negedge clk_sys);
      ext_load_ir(EXTEST_OP);
      if (!extest_on || tap != T_RTI) fail("external TAP: EXTEST not loaded");
      repeat (300) @(negedge clk_sys);
      if (!scan_guard) fail("target guard not tripped with TCK stopped under EXTEST");
    end else guard_force = 1'b1;
    set_ext_idle(0);
    run_mask = all;
    expected_program(1, all);
    @(negedge clk_sys);
    cmd_q = {};
    start_run();
    trst_edge = -1;
    low_edge  = -1;
    while (!lbist_done && cycles < start_edge + 400000) begin
      @(negedge clk_sys);
      if (trst_edge < 0 && !tgt_trst_n) begin
        trst_edge = cycles;
        if (!(scan_guard | guard_force)) fail("guard level low before the RESET phase's TRST");
      end
      if (drop >= 0 && trst_edge >= 0 && cycles >= trst_edge + drop) guard_force = 1'b0;
      if (trst_edge >= 0 && low_edge < 0 && !(scan_guard | guard_force)) low_edge = cycles;
    end
    wait_done(400000);
    n_runs++;
    $display("stale trip (%s): tgt_trst_n fell at +%0d, guard level low %0d cycles later",
             drop < 0 ? "target" : $sformatf("forced, drop %0d", drop), trst_edge - start_edge,
             low_edge - trst_edge);
    if (trst_edge < 0 || low_edge < 0) fail("no TRST or the guard level never dropped");
    check_program();
    check_results(x_cause, x_first, x_count, 1'b1, 1'b1);
    if (lbist_pass !== 1'b1) fail("run with a trip left from before it did not pass");
    check_handed_back();
    if (scan_guard) fail("target guard still tripped after the run");
    if (drop < 0) begin
      scan_cfg({8'h20, 24'(STALL_CYCLES)});
      scan_cfg({8'h40, 24'h0});
    end
  endtask

  // A guard level raised during the test still stops it with GUARD: in the
  // INTEGRITY phase (the IDCODE scan: no EXTEST follows) or in PATTERNS.
  task automatic guard_in_run(input bit in_patterns);
    logic [N_BIDIR-1:0] all;
    int ext0;
    all = '1;
    configure(1, all, 4);
    set_core(all);
    set_ext_idle(0);
    @(negedge clk_sys);
    ext0 = extest_cycles;
    start_run();
    if (in_patterns) begin
      wait (extest_on);
      repeat ($urandom_range(3000)) @(negedge clk_sys);
    end else wait (tap == T_SHIFT_DR);
    @(negedge clk_sys);
    guard_force = 1'b1;
    wait_done(400000);
    guard_force = 1'b0;
    n_runs++;
    clear_model();
    check_results(5, 1023, 0, 1'b0, 1'b1);
    if (!in_patterns && extest_cycles != ext0)
      fail("EXTEST reached after a guard level in INTEGRITY");
    check_handed_back();
  endtask

  task automatic t_stale_trip();
    stale_run(-1);
    stale_run(0);
    stale_run(3);
    stale_run(6);
    stale_run(-1);
    guard_in_run(1'b0);
    guard_in_run(1'b1);
    check_ext_idcode("after the stale trips");
  endtask

  // ABORT applied over the last edges of a passing run. Before the edge that
  // raises lbist_done it is accepted (cause ABORT, SUMMARY pass 0, lbist_pass
  // 0, no CFG_ERROR); at or after it, it arrives after the run: CFG_ERROR 7,
  // cause NONE, SUMMARY pass 1, lbist_pass 1. The class comes from the
  // measured done edge of each run.
  task automatic t_abort_done();
    logic [N_BIDIR-1:0] all;
    int d_rel, n_acc, n_ref;
    bit at_last, before_last;
    all = '1;
    f_kind = F_NONE;
    full_run(1, all, 0, 1'b0);
    if (lbist_pass !== 1'b1) fail("reference run did not pass");
    d_rel = done_edge - start_edge;
    n_acc = 0;
    n_ref = 0;
    at_last = 1'b0;
    before_last = 1'b0;
    for (int off = -8; off <= 3; off++) begin
      int a;
      logic [31:0] rec;
      model_diag(1, all);
      set_core(all);
      expected_program(1, all);
      @(negedge clk_sys);
      cmd_q = {};
      start_run();
      a = start_edge + d_rel + off;
      stop_at(a, 1'b0);
      wait_done(400000);
      @(negedge clk_sys);
      done_edge = done_rise;
      n_runs++;
      check_program();
      if (a == done_rise) at_last = 1'b1;
      if (a == done_rise - 1) before_last = 1'b1;
      if (a < done_rise) begin
        n_acc++;
        clear_model();
        if (cfg_q.size() != 0)
          fail($sformatf("ABORT at done%0d: record %08h", a - done_rise, cfg_q[0]));
        check_results(6, 1023, 0, 1'b1, 1'b1);
      end else begin
        n_ref++;
        next_cfg_rec(rec);
        if (rec[31:27] != {4'h6, 1'b0} || rec[26:20] != 7'h43 || rec[19:0] != 20'd7)
          fail($sformatf(
               "ABORT at done+%0d: record %08h, expected CFG_ERROR code 7", a - done_rise, rec));
        check_results(0, 1023, 0, 1'b1, 1'b1);
      end
      check_handed_back();
    end
    $display(
        "ABORT over the run's end: %0d accepted before the done edge, %0d refused at or after it",
        n_acc, n_ref);
    if (!at_last || !before_last) fail("the sweep missed the done edge or the edge before it");
    check_ext_idcode("after the ABORTs at the run's end");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pass";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    pull   = rand_mask(50);
    in_val = N_IN'($urandom);
    power_up();
    case (test_name)
      "pass": t_pass();
      "faults": t_faults();
      "chain": t_chain();
      "badid": t_badid();
      "abort": t_abort();
      "reset": t_reset();
      "guard": t_guard();
      "extclk": t_extclk();
      "trst": t_trst();
      "abort_mask": t_abort_mask();
      "guard_mask": t_guard_mask();
      "stale_trip": t_stale_trip();
      "abort_done": t_abort_done();
      default: fail({"unknown test ", test_name});
    endcase
    if (ext_reads == 0) fail("no external IDCODE read");
    if (program_words != 0)
      $display(
          "FIGURE top_lbist_program_words_as_model value=%0d words over %0d runs target=all",
          program_words,
          program_runs
      );
    if (errors == 0)
      $display(
          "PASS tb_lbist_top test=%s seed=%0d runs=%0d N_BIDIR=%0d",
          test_name,
          seed,
          n_runs,
          N_BIDIR
      );
    else $display("FAIL tb_lbist_top test=%s seed=%0d errors=%0d", test_name, seed, errors);
    $finish;
  end

endmodule
