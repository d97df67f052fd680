// Top-level test of vox_fmon against doc/vox_fmon.rst: independent clk_ref and
// clk_sys with chosen ratio, phase and jitter, an s_cfg driver, an m_evt sink
// with back-pressure, and a reference model of windows, verdicts, commands,
// config rules and records with a scoreboard. One scenario a run (+test=);
// time is in picoseconds (built with --timescale 1ps/1ps).

module tb_fmon_top;

  // ------------------------------------------------------------------ parameters (defaults)
  localparam int P_WINDOW = 250;
  localparam int P_LOW = 3800;
  localparam int P_HIGH = 4200;
  localparam int P_PERIOD = 0;
  localparam int RT = 16;
  localparam int SPR = 16;
  localparam int COUNT_MAX = (1 << 20) - 1;
  localparam int WINDOW_MAX = 65535;
  localparam int WINDOW_MIN = RT + 8;
  // 25 MHz reference, 400 MHz nominal clk_sys. clk_ref edges fall on even
  // picoseconds and clk_sys edges on odd ones, so no two edges coincide and
  // the model's edge count is exact.
  localparam longint T_REF = 40000;
  localparam longint REF_HALF = T_REF / 2;
  localparam longint SYS_HALF_NOM = 1250;
  localparam longint T_SYS_NOM = 2 * SYS_HALF_NOM;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  // Integration requirements: resets held at least 4 cycles of their clock,
  // in any order.
  localparam int RST_MIN = 4;
  localparam int RST_MAX = 12;
  // Record types (doc/vox_fmon.rst, Events).
  localparam int T_LOW = 1;
  localparam int T_HIGH = 2;
  localparam int T_LOSS = 3;
  localparam int T_CLEAR = 4;
  localparam int T_COMMIT = 5;
  localparam int T_CFG_ERROR = 6;
  localparam int T_READBACK = 7;
  localparam int T_SELFTEST = 8;
  localparam int T_RESTART = 9;
  localparam int TAG_CLEAR = 7'h42;
  localparam int CODE_CLEAR_REFUSED = 7;
  // Config indices.
  localparam int IDX_LOW = 8'h00;
  localparam int IDX_HIGH = 8'h01;
  localparam int IDX_WINDOW = 8'h02;
  localparam int IDX_PERIOD = 8'h03;
  localparam int IDX_STATUS = 8'h10;
  localparam int IDX_LATEST = 8'h11;
  localparam int IDX_COMMITS = 8'h12;
  localparam int IDX_COMMIT = 8'h40;
  localparam int IDX_DISCARD = 8'h41;
  localparam int IDX_CLEARCMD = 8'h42;
  localparam int IDX_SELFTEST = 8'h43;
  // Expected-record kinds of the reference-domain stream.
  localparam int EXP_VERDICT = 0;
  localparam int EXP_CLEAR = 1;
  localparam int EXP_SELFTEST = 2;
  localparam int EXP_RESTART = 3;
  // Tri-state model knowledge.
  localparam int UNKNOWN = 2;
  // clk_sys modes.
  localparam int SYS_RUN = 0;
  localparam int SYS_STOP_HIGH = 1;
  localparam int SYS_STOP_LOW = 2;
  // A received record is matched once every window it could belong to has
  // been classified (a window is classified RESP_TIMEOUT + 1 cycles after it
  // ends).
  localparam longint MATCH_DELAY = (RT + 4) * T_REF;
  localparam int WATCHDOG_REF_CYCLES = 2_000_000;
  localparam int MAX_FAIL_LINES = 40;
  // Handshake time at a clk_sys faster than 5 f_ref (doc: Latency budget).
  localparam int H_FAST = 5;

  // ------------------------------------------------------------------ DUT
  logic clk_ref = 1'b0;
  logic clk_sys = 1'b0;
  logic rst_ref = 1'b1;  // both resets asserted at power-up (integration rules)
  logic rst_sys = 1'b1;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  logic m_evt_ready = 1'b1;
  wire fault;
  wire fault_sys;
  wire s_cfg_ready;
  wire m_evt_valid;
  wire [31:0] m_evt_data;

  vox_fmon u_dut (
      .clk_ref    (clk_ref),
      .rst_ref    (rst_ref),
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .fault      (fault),
      .fault_sys  (fault_sys),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data (s_cfg_data),
      .m_evt_valid(m_evt_valid),
      .m_evt_ready(m_evt_ready),
      .m_evt_data (m_evt_data)
  );

  // ------------------------------------------------------------------ bookkeeping
  int errors = 0;
  bit trace = 1'b0;
  int seed = 1;
  string test_name = "range";
  longint ref_cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t %s", $time, msg);
  endtask

  function automatic longint rand_range(input longint lo, input longint hi);
    if (hi <= lo) return lo;
    return lo + longint'($urandom_range(0, 32'(hi - lo)));
  endfunction

  // Even jitter in [-2*half_units, 2*half_units] ps keeps each clock on its parity.
  function automatic longint even_jitter(input int half_units);
    if (half_units == 0) return 0;
    return 2 * (longint'($urandom_range(0, 2 * half_units)) - longint'(half_units));
  endfunction

  // ------------------------------------------------------------------ clocks
  int ref_jitter_units = 0;
  initial begin
    longint ideal;
    ideal = 0;
    if (trace) $display("TRACE clk_ref starts");
    forever begin
      ideal += REF_HALF;
      #(ideal + even_jitter(ref_jitter_units) - $time);
      clk_ref = ~clk_ref;
    end
  end

  longint sys_half = SYS_HALF_NOM;  // even picoseconds
  int sys_jitter_units = 0;
  int sys_mode = SYS_RUN;
  longint sys_edges = 0;
  longint last_sys_rise = 0;
  longint sys_stopped_at = NEVER;  // time of the last rising edge of a stop
  longint sys_ideal;

  initial begin
    longint target;
    sys_ideal = 2 * longint'($urandom_range(1, 1249)) + 1;
    forever begin
      sys_ideal += sys_half;
      target = sys_ideal + even_jitter(sys_jitter_units);
      if (target <= $time) target = $time + 2;
      #(target - $time);
      if (sys_mode != SYS_RUN && clk_sys == (sys_mode == SYS_STOP_HIGH)) begin
        sys_stopped_at = last_sys_rise;
        wait (sys_mode == SYS_RUN);
        sys_stopped_at = NEVER;
        sys_ideal = $time - ($time % 2) + 1;
      end else begin
        clk_sys = ~clk_sys;
        if (clk_sys) begin
          sys_edges++;
          last_sys_rise = $time;
        end
      end
    end
  end

  // Half period in even ps for a clk_sys of ratio times the nominal frequency.
  function automatic longint half_for(input real ratio);
    longint h;
    h = longint'($rtoi(real'(SYS_HALF_NOM) / ratio));
    if (h % 2 != 0) h++;
    return h;
  endfunction

  always @(posedge clk_ref) begin
    ref_cycles++;
    if (trace && (ref_cycles % 100 == 0 || ref_cycles < 5)) begin
      $display("TRACE ref cycle %0d t=%0t sys_edges=%0d", ref_cycles, $time, sys_edges);
      $fflush;
    end
    if (ref_cycles > WATCHDOG_REF_CYCLES) begin
      $display("FAIL watchdog: %0d clk_ref cycles", ref_cycles);
      $finish;
    end
  end

  // ------------------------------------------------------------------ disturbances
  // Intervals in which clk_sys was stopped or held in rst_sys; a window that
  // touches one is not predicted exactly.
  longint dist_s[$];
  longint dist_e[$];
  int open_dist = -1;

  function automatic bit disturbed(input longint s, input longint e);
    foreach (dist_s[i]) if (dist_s[i] <= e && dist_e[i] >= s) return 1'b1;
    return 1'b0;
  endfunction

  // clk_sys has made no edge in [s, e] for certain.
  function automatic bit dead_over(input longint s, input longint e);
    foreach (dist_s[i]) if (dist_s[i] <= s && dist_e[i] >= e) return 1'b1;
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------ cfg model
  typedef struct {
    int low;
    int high;
    int window;
    int period;
  } set_t;
  localparam set_t PARAM_SET = '{low: P_LOW, high: P_HIGH, window: P_WINDOW, period: P_PERIOD};
  set_t cfg_active = PARAM_SET;
  set_t cfg_shadow = PARAM_SET;
  bit cfg_poisoned = 1'b0;
  int commit_count = 0;
  int commits_in_flight = 0;

  // Reference-domain model state.
  set_t ref_active = PARAM_SET;
  bit ref_pending = 1'b0;
  set_t ref_pending_set;
  bit ref_pending_is_commit = 1'b0;
  longint ref_pending_from = 0;
  int model_fault = 0;  // 0, 1 or UNKNOWN
  int model_in_range = 0;
  int model_armed = 0;
  int judged_vmin = -1;
  int judged_vmax = -1;
  longint clear_fall_until = -1;
  bit stale_model = 1'b1;
  // Periodic self-test: judged windows since the last self-test, and the
  // self-tests run since rst_ref (STATUS); -1 where the model cannot know.
  int model_period_count = 0;
  int model_st_count = 0;
  longint last_st_t = 0;
  int n_st_expected = 0;
  int n_st_periodic = 0;

  // ------------------------------------------------------------------ expected records
  typedef struct {
    int kind;
    bit mandatory;
    longint t;
    bit allow_low;
    bit allow_high;
    bit allow_loss;
    int vmin;
    int vmax;
    int low;
    int high;
    bit clear_ok;
    bit clear_refuse;
    int win;
    longint t_lo;  // the record's FIFO write lies in [t_lo, t_hi]
    longint t_hi;
  } exp_t;
  exp_t ref_exp[$];

  typedef struct {
    longint t;
    logic [31:0] data;
  } rx_t;
  rx_t ref_rx[$];

  typedef struct {
    logic [31:0] value;
    logic [31:0] mask;
    bit mandatory;
  } cexp_t;
  cexp_t cfg_exp[$];
  cexp_t commit_exp[$];

  int n_records = 0;
  int n_lost_marked = 0;
  // rst_sys intervals [rise, fall]: the record FIFO's write side is in reset
  // for certain from two clk_sys cycles after the rise to the fall, and may be
  // until a few clk_ref cycles after it (Resets, Events).
  longint sysrst_s[$];
  longint sysrst_e[$];
  longint sysrst_half[$];
  // A record refused for certain during the write-side reset: the first
  // record written after it must carry lost.
  bit lost_due = 1'b0;
  longint lost_due_t = -1;
  int n_refused_certain = 0;
  int n_lost_after_refusal = 0;
  int n_lost_unexplained = 0;
  longint prev_ref_tw = 0;

  int n_dropped_mandatory = 0;
  int n_cfg_records = 0;
  bit lost_expected_possible = 1'b0;

  function automatic exp_t exp_blank(input int kind, input longint t);
    exp_t e;
    e.kind = kind;
    e.mandatory = 1'b1;
    e.t = t;
    e.allow_low = 0;
    e.allow_high = 0;
    e.allow_loss = 0;
    e.vmin = -1;
    e.vmax = -1;
    e.low = 0;
    e.high = 0;
    e.clear_ok = 0;
    e.clear_refuse = 0;
    e.win = -1;
    e.t_lo = -1;
    e.t_hi = -1;
    return e;
  endfunction

  function automatic bit in_vrange(input exp_t e, input int v);
    if (e.vmin < 0) return 1'b1;
    return v >= e.vmin && v <= e.vmax;
  endfunction

  function automatic bit exp_matches(input exp_t e, input logic [31:0] r);
    int typ = int'(r[31:28]);
    int tag = int'(r[26:20]);
    int v = int'(r[19:0]);
    case (e.kind)
      EXP_VERDICT: begin
        if (tag != 0) return 0;
        if (typ == T_LOW) return e.allow_low && in_vrange(e, v) && v < e.low;
        if (typ == T_HIGH) return e.allow_high && in_vrange(e, v) && v > e.high;
        if (typ == T_LOSS) return e.allow_loss && v == RT;
        return 0;
      end
      EXP_SELFTEST: begin
        if (typ != T_SELFTEST || !in_vrange(e, v)) return 0;
        return tag[0] == !((v < e.high) || (v > e.low)) && tag[1] == (v < e.high)
            && tag[2] == (v > e.low) && tag[6:3] == 0;
      end
      EXP_CLEAR: begin
        if (typ == T_CLEAR) return e.clear_ok && tag == 0 && in_vrange(e, v);
        if (typ == T_CFG_ERROR)
          return e.clear_refuse && tag == TAG_CLEAR && v == CODE_CLEAR_REFUSED;
        return 0;
      end
      EXP_RESTART: return typ == T_RESTART && tag == 0 && v == 0;
      default: return 0;
    endcase
  endfunction

  function automatic string exp_str(input exp_t e);
    return $sformatf(
        "kind=%0d win=%0d t=%0t..%0t mand=%0d low/high/loss=%0d%0d%0d v=[%0d,%0d] lim=%0d..%0d clr=%0d%0d",
        e.kind,
        e.win,
        e.t_lo,
        e.t_hi,
        e.mandatory,
        e.allow_low,
        e.allow_high,
        e.allow_loss,
        e.vmin,
        e.vmax,
        e.low,
        e.high,
        e.clear_ok,
        e.clear_refuse
    );
  endfunction

  // Power-up level of the record FIFO's asynchronous resets. A flop whose
  // asynchronous set or reset input is 1 from power-up is held by that level
  // in silicon; two-state simulation has no asserting edge for it. So: a
  // registered read reset that powers up at 1 holds the write side's reset
  // synchronizer set until it falls, and a write reset at 1 holds the write
  // pointer at 0 until the write side's first edge, which then holds it.
  initial begin
    #0;
    fork
      if (u_dut.u_rec_fifo.rd_rst_reg === 1'b1) begin
        force u_dut.u_rec_fifo.u_wr_rst_sync.rst_chain_reg = '1;
        wait (u_dut.u_rec_fifo.rd_rst_reg === 1'b0);
        release u_dut.u_rec_fifo.u_wr_rst_sync.rst_chain_reg;
      end
      if (u_dut.u_rec_fifo.rd_rst_reg === 1'b1 || u_dut.u_rec_fifo.wr_rst === 1'b1) begin
        force u_dut.u_rec_fifo.wr_gray_reg = '0;
        @(posedge clk_ref);
        #1;
        release u_dut.u_rec_fifo.wr_gray_reg;
      end
    join
  end

  // FIFO write times of the reference-domain records, observed on the
  // block's FIFO write port only to place each delivered record in time
  // (a dropped write is passed over).
  rx_t wr_log[$];
  always @(posedge clk_ref)
    if (u_dut.fifo_wr_valid === 1'b1)
      wr_log.push_back('{t: $time, data: u_dut.fifo_wr_data});

  // In-order match of reference-domain records: a mandatory expectation may
  // be passed over only by a record that carries lost.
  task automatic match_ref(input bit flush);
    while (ref_rx.size() > 0 && (flush || ref_rx[0].t + MATCH_DELAY <= $time)) begin
      rx_t r = ref_rx.pop_front();
      int found = -1;
      longint tw = -1;
      while (wr_log.size() > 0) begin
        rx_t wl = wr_log.pop_front();
        if (wl.data == r.data) begin
          tw = wl.t;
          break;
        end
      end
      if (tw < 0) fail($sformatf("record %08h delivered but never written into the FIFO", r.data));
      foreach (ref_exp[i]) begin
        if (ref_exp[i].t_lo <= tw && tw <= ref_exp[i].t_hi && exp_matches(ref_exp[i], r.data)) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected reference-domain record %08h written at %0t received at %0t",
             r.data,
             tw,
             r.t
             ));
        continue;
      end
      if (r.data[27]) begin
        n_lost_marked++;
        if (found == 0)
          fail(
              $sformatf(
              "record %08h written at %0t carries lost but nothing expected was dropped", r.data, tw
              ));
        if (!lost_expected_possible && !sysrst_touches(prev_ref_tw, tw)) n_lost_unexplained++;
      end
      if (lost_due && tw > lost_due_t) begin
        // Events: a record refused while the FIFO's write side is in reset
        // sets lost in the first record written after it.
        if (!sysrst_starts_in(lost_due_t, tw)) begin
          if (!r.data[27])
            fail($sformatf(
                 "record %08h written at %0t: no lost after a record refused at %0t in the FIFO's write-side reset",
                 r.data,
                 tw,
                 lost_due_t
                 ));
          else n_lost_after_refusal++;
        end
        lost_due = 1'b0;
      end
      prev_ref_tw = tw;
      for (int i = 0; i < found; i++) begin
        if (ref_exp[i].mandatory) begin
          if (r.data[27]) n_dropped_mandatory++;
          else
            fail($sformatf("missing record (%s), next received %08h", exp_str(ref_exp[i]), r.data));
        end
      end
      for (int i = 0; i <= found; i++) void'(ref_exp.pop_front());
    end
  endtask

  task automatic match_cfg(input logic [31:0] r);
    int typ = int'(r[31:28]);
    if (r[27]) fail($sformatf("cfg_ctrl record %08h carries lost", r));
    if (typ == T_COMMIT) begin
      while (commit_exp.size() > 0 && !commit_exp[0].mandatory && ((r ^ commit_exp[0].value) & commit_exp[0].mask) != 0)
      void'(commit_exp.pop_front());
      if (commit_exp.size() == 0) fail($sformatf("unexpected COMMIT record %08h", r));
      else begin
        cexp_t c = commit_exp.pop_front();
        if (((r ^ c.value) & c.mask) != 0)
          fail($sformatf("COMMIT record %08h, model %08h", r, c.value));
      end
    end else begin
      while (cfg_exp.size() > 0 && !cfg_exp[0].mandatory && ((r ^ cfg_exp[0].value) & cfg_exp[0].mask) != 0)
      void'(cfg_exp.pop_front());
      if (cfg_exp.size() == 0) fail($sformatf("unexpected cfg_ctrl record %08h", r));
      else begin
        cexp_t c = cfg_exp.pop_front();
        if (((r ^ c.value) & c.mask) != 0)
          fail($sformatf("cfg_ctrl record %08h, model %08h mask %08h", r, c.value, c.mask));
      end
    end
  endtask

  // ------------------------------------------------------------------ record sink
  int sink_ready_pct = 100;
  bit sink_hold = 1'b0;  // ready forced low (a stalled sink)
  logic held_valid = 1'b0;
  logic [31:0] held_data;
  always @(posedge clk_sys) begin
    if (held_valid && !rst_sys && (!m_evt_valid || m_evt_data != held_data))
      fail($sformatf("m_evt record %08h withdrawn or changed while not taken", held_data));
    held_valid = m_evt_valid && !m_evt_ready && !rst_sys;
    held_data  = m_evt_data;
    if (m_evt_valid && m_evt_ready && !rst_sys) begin
      int typ;
      typ = int'(m_evt_data[31:28]);
      n_records++;
      if (trace) $display("TRACE record %08h at %0t", m_evt_data, $time);
      if (typ < 1 || typ > 9) fail($sformatf("record of unknown type %08h", m_evt_data));
      else if (typ == T_COMMIT || typ == T_READBACK || (typ == T_CFG_ERROR && m_evt_data[19:0] != CODE_CLEAR_REFUSED)) begin
        n_cfg_records++;
        match_cfg(m_evt_data);
      end else ref_rx.push_back('{t: $time, data: m_evt_data});
    end
    #1;
    m_evt_ready <= !sink_hold && ($urandom_range(1, 100) <= sink_ready_pct);
  end

  // ------------------------------------------------------------------ windows
  typedef struct {
    int id;
    int k;
    longint t_start;
    longint t_end;
    set_t set;
    longint n;
    int judge_period;  // SELFTEST_PERIOD active at this window's JUDGE
  } win_t;
  win_t open_win;
  bit win_open = 1'b0;
  win_t closed_q[$];
  int win_id = 0;
  int epoch_k = 0;
  int ref_down = P_WINDOW - 1;
  bit ref_in_reset = 1'b1;
  longint win_edges_start = 0;
  longint last_boundary_t = 0;
  longint next_boundary_t = NEVER;
  longint last_rst_ref_t = -1;
  int n_boundaries = 0;

  // Figures.
  int n_judged_clean = 0;
  int n_judged_in_band = 0;  // judged windows whose count lies inside the limits for certain
  int n_loss_windows = 0;

  // The reference-domain model: window generator, COMMIT application and
  // RESTART, per clk_ref edge.
  always @(posedge clk_ref) begin
    if (rst_ref) begin
      ref_in_reset = 1'b1;
      last_rst_ref_t = $time;
      ref_down = P_WINDOW - 1;
      ref_active = PARAM_SET;
      // Fail-safe: rst_ref sets fault.
      model_fault = 1;
      model_in_range = 0;
      model_armed = 0;
      judged_vmin = -1;
      judged_vmax = -1;
      win_open = 1'b0;
      epoch_k = 0;
      stale_model = 1'b1;
      model_period_count = 0;
      model_st_count = 0;
      last_st_t = $time;
      // rst_ref clears the lost flag: a refusal before it is reported by
      // RESTART, not by lost.
      lost_due = 1'b0;
      // The resync brings cfg_ctrl's active set at the first boundary.
      ref_pending = 1'b1;
      ref_pending_set = cfg_active;
      ref_pending_is_commit = 1'b0;
      ref_pending_from = 0;
      next_boundary_t = NEVER;
    end else begin
      if (ref_in_reset) begin
        exp_t e;
        e = exp_blank(EXP_RESTART, $time);
        ref_in_reset = 1'b0;
        push_ref(e);
        // Window 1 runs from the last edge that sampled rst_ref.
        open_window(last_rst_ref_t, P_WINDOW);
        ref_down--;
      end else if (ref_down == 0) begin
        boundary();
      end else ref_down--;
    end
  end

  task automatic open_window(input longint t, input int w);
    win_open = 1'b1;
    open_win.id = win_id++;
    open_win.k = ++epoch_k;
    open_win.t_start = t;
    open_win.set = ref_active;
    open_win.set.window = w;
    win_edges_start = sys_edges;
    ref_down = w - 1;
    next_boundary_t = t + longint'(w) * T_REF;
  endtask

  task automatic boundary();
    win_t w = open_win;
    w.t_end = $time;
    w.n = sys_edges - win_edges_start;
    n_boundaries++;
    if (trace)
      $display("TRACE boundary %0d at %0t n=%0d fault=%b", n_boundaries, $time, w.n, fault);
    last_boundary_t = $time;
    if (ref_pending && ref_pending_from <= $time) begin
      ref_active  = ref_pending_set;
      ref_pending = 1'b0;
      stale_model = 1'b0;
      if (ref_pending_is_commit) begin
        commit_count++;
        commits_in_flight--;
        commit_exp.push_back('{value: {4'(T_COMMIT), 1'b0, 7'h0, 20'(commit_count)},
                             mask: 32'hFFFF_FFFF, mandatory: 1'b1});
      end
    end
    // A SELFTEST_PERIOD applied here counts from this window's JUDGE on.
    w.judge_period = ref_active.period;
    closed_q.push_back(w);
    open_window($time, ref_active.window);
  endtask

  // Classification of each window once its timeout has passed.
  always @(posedge clk_ref) begin
    // A window that nothing disturbed is classified once its count is due
    // (handshake time H); any other once its timeout has passed.
    while (closed_q.size() > 0) begin
      win_t w;
      w = closed_q[0];
      if ($time > w.t_end + 7 * T_REF && !disturbed(
              w.t_start - 3 * T_REF, $time
          ) && last_rst_ref_t < w.t_end)
        classify(w, 1'b1);
      else if ($time > w.t_end + longint'(RT + 1) * T_REF) classify(w, 1'b0);
      else break;
      void'(closed_q.pop_front());
    end
    match_ref(1'b0);
  end

  longint fault_rise_t = -1;
  longint fault_fall_t = -1;
  longint unexplained_rise = -1;
  always @(fault) begin
    if (fault === 1'b1) begin
      fault_rise_t = $time;
      // rst_ref sets fault; any other rise needs a verdict.
      if (!rst_ref) unexplained_rise = $time;
    end else if (fault === 1'b0 && $time > 0) begin
      fault_fall_t = $time;
      // Only an accepted CLEAR lowers fault.
      if (rst_ref || $time > clear_fall_until) fail("fault fell without an accepted CLEAR");
    end
  end
  // fault is 1 from the first edge that samples rst_ref.
  logic rst_ref_sampled = 1'b0;
  always @(posedge clk_ref) begin
    if (rst_ref && rst_ref_sampled && fault !== 1'b1) fail("fault low during rst_ref");
    rst_ref_sampled = rst_ref;
  end

  // Some rst_sys interval, widened by the write side's release, meets (s, e].
  function automatic bit sysrst_touches(input longint s, input longint e);
    foreach (sysrst_s[i]) if (sysrst_s[i] <= e && sysrst_e[i] + 6 * T_REF > s) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit sysrst_starts_in(input longint s, input longint e);
    foreach (sysrst_s[i]) if (sysrst_s[i] > s && sysrst_s[i] <= e) return 1'b1;
    return 1'b0;
  endfunction

  // The write interval [s, e] lies where the write side is in reset for
  // certain.
  function automatic bit wr_reset_certain(input longint s, input longint e);
    foreach (sysrst_s[i]) if (sysrst_s[i] + 6 * sysrst_half[i] < s && e < sysrst_e[i]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic push_ref(input exp_t e);
    // Records written while the FIFO's write side is in reset are dropped
    // without lost.
    if (rst_sys || e.t <= records_optional_until) e.mandatory = 1'b0;
    if (e.t_lo < 0) begin
      e.t_lo = e.t;
      case (e.kind)
        EXP_VERDICT: e.t_hi = e.t + longint'(RT + 3) * T_REF;
        EXP_SELFTEST: e.t_hi = e.t + longint'(RT + 4) * T_REF;
        EXP_CLEAR: e.t_hi = e.t + 24 * T_REF;
        default: begin
          e.t_lo = e.t - T_REF;
          e.t_hi = e.t + 3 * T_REF;
        end
      endcase
    end
    // A LOSS is written at its timeout edge exactly; others somewhere in
    // their interval.
    if (e.kind == EXP_VERDICT && e.allow_loss && !e.allow_low && !e.allow_high
        && e.t_lo == e.t && wr_reset_certain(
            e.t_lo - T_REF, e.t_lo + T_REF
        ) || e.kind != EXP_VERDICT && wr_reset_certain(
            e.t_lo, e.t_hi
        )) begin
      e.mandatory = 1'b0;
      n_refused_certain++;
      if (!lost_due) lost_due_t = e.t_lo + T_REF;
      lost_due = 1'b1;
      if (trace) $display("TRACE refused in the write-side reset: %s", exp_str(e));
    end
    if (trace) $display("TRACE expect %s", exp_str(e));
    ref_exp.push_back(e);
  endtask

  task automatic classify(input win_t w, input bit early);
    exp_t e = exp_blank(EXP_VERDICT, w.t_end);
    bit clean;
    bit verdict_possible;
    longint deadline;
    e.win = w.id;
    e.low = w.set.low;
    e.high = w.set.high;
    clean = early || !disturbed(w.t_start - 3 * T_REF, w.t_end + longint'(RT + 1) * T_REF);
    verdict_possible = 1'b0;
    deadline = w.t_end + H_FAST * T_REF;
    if (last_rst_ref_t >= w.t_end) begin
      // rst_ref came before this window's verdict was due: the model state
      // was reset with it; any verdict may have been written before.
      e.allow_low  = 1'b1;
      e.allow_high = 1'b1;
      e.allow_loss = 1'b1;
      e.mandatory  = 1'b0;
      push_ref(e);
      verdict_possible = 1'b1;
    end else if (!early && dead_over(w.t_end - T_REF, w.t_end + longint'(RT) * T_REF)) begin
      // No clk_sys edge from before the boundary through its timeout.
      e.allow_loss = 1'b1;
      deadline = w.t_end + longint'(RT) * T_REF;
      e.t = deadline;
      push_ref(e);
      model_fault = 1;
      model_in_range = 0;
      verdict_possible = 1'b1;
      n_loss_windows++;
      check_deadline(w, deadline);
    end else if (clean && w.k == 1) begin
      // The first window after rst_ref is never judged.
    end else if (clean) begin
      // From the second window on (Verdict FSM, Response matching): the
      // first window's count word is accepted when nothing disturbed it, so
      // the chain rule lets the second be judged.
      int nmin = int'(w.n) - 1;
      int nmax = int'(w.n) + 1;
      if (nmax > COUNT_MAX) nmax = COUNT_MAX;
      if (nmin > COUNT_MAX) nmin = COUNT_MAX;
      e.vmin = nmin;
      e.vmax = nmax;
      n_judged_clean++;
      if (nmax < w.set.low || nmin > w.set.high) begin
        e.allow_low  = nmax < w.set.low;
        e.allow_high = nmin > w.set.high;
        push_ref(e);
        model_fault = 1;
        model_in_range = 0;
        verdict_possible = 1'b1;
        check_deadline(w, deadline);
      end else if (nmin >= w.set.low && nmax <= w.set.high) begin
        model_in_range = 1;
        n_judged_in_band++;
      end else begin
        e.allow_low  = nmin < w.set.low;
        e.allow_high = nmax > w.set.high;
        e.mandatory  = 1'b0;
        push_ref(e);
        if (model_fault == 0) model_fault = UNKNOWN;
        model_in_range   = UNKNOWN;
        verdict_possible = 1'b1;
      end
      judged_vmin = nmin;
      judged_vmax = nmax;
      selftest_model(w, nmin, nmax, 1'b1);
    end else begin
      // A window touched by a stop or by rst_sys: any verdict may come.
      e.allow_low  = 1'b1;
      e.allow_high = 1'b1;
      e.allow_loss = 1'b1;
      e.mandatory  = 1'b0;
      push_ref(e);
      if (model_fault == 0) model_fault = UNKNOWN;
      model_in_range = UNKNOWN;
      judged_vmin = -1;
      judged_vmax = -1;
      verdict_possible = 1'b1;
      selftest_model(w, -1, -1, 1'b0);
    end
    // A fault rise must come from a window that allows a verdict.
    if (unexplained_rise >= 0) begin
      if (verdict_possible && unexplained_rise > w.t_end
          && unexplained_rise <= w.t_end + longint'(RT + 2) * T_REF)
        unexplained_rise = -1;
      else if (unexplained_rise <= w.t_end)
        fail($sformatf("fault rose at %0t with no verdict due", unexplained_rise));
    end
  endtask

  // Self-test after a window's JUDGE (Self-test): armed by SELFTEST or due
  // by the period count; one self-test serves both. judged: the window is
  // judged for certain (else it may or may not be).
  task automatic selftest_model(input win_t w, input int vmin, input int vmax, input bit judged);
    bit due_certain;
    bit due_possible;
    bit ran_certain;
    bit ran_possible;
    due_certain = w.judge_period != 0 && model_period_count >= 0
        && model_period_count >= w.judge_period - 1;
    due_possible = w.judge_period != 0 && (model_period_count < 0
        || model_period_count >= w.judge_period - 1);
    ran_certain = judged && (model_armed == 1 || due_certain);
    ran_possible = model_armed != 0 || due_possible;
    if (ran_possible) begin
      exp_t s = exp_blank(EXP_SELFTEST, w.t_end);
      s.vmin = vmin;
      s.vmax = vmax;
      s.low = w.set.low;
      s.high = w.set.high;
      s.win = w.id;
      s.mandatory = ran_certain;
      push_ref(s);
      last_st_t = w.t_end;
    end
    if (ran_certain) begin
      n_st_expected++;
      if (model_armed != 1) n_st_periodic++;
      model_period_count = 0;
      if (model_st_count >= 0) model_st_count = (model_st_count + 1) % 256;
      model_armed = 0;
    end else if (ran_possible) begin
      model_period_count = -1;
      model_st_count = -1;
      model_armed = judged ? 0 : UNKNOWN;
    end else if (w.judge_period != 0) begin
      if (!judged) model_period_count = -1;
      else if (model_period_count >= 0) model_period_count++;
    end
  endtask

  task automatic check_deadline(input win_t w, input longint deadline);
    if (fault !== 1'b1)
      fail($sformatf("window %0d ending %0t: verdict due, fault is %b", w.id, w.t_end, fault));
    else if (fault_rise_t > deadline && fault_rise_t > w.t_end)
      fail($sformatf("window %0d: fault at %0t, due by %0t", w.id, fault_rise_t, deadline));
    if (fault_rise_t > w.t_end) unexplained_rise = -1;
  endtask

  // ------------------------------------------------------------------ s_cfg driver
  longint last_handshake_t = 0;
  int idle_pct = 30;
  // Set by a scenario that models a command itself at the time the
  // specification says it takes effect, not at its handshake.
  bit cfg_model_deferred = 1'b0;

  task automatic cfg_send(input logic [31:0] word);
    @(posedge clk_sys);
    while ($urandom_range(1, 100) <= idle_pct) @(posedge clk_sys);
    #1;
    s_cfg_valid = 1'b1;
    s_cfg_data  = word;
    do @(posedge clk_sys); while (!(s_cfg_ready && !rst_sys));
    last_handshake_t = $time;
    if (!cfg_model_deferred) cfg_model(word);
    #1;
    s_cfg_valid = 1'b0;
    s_cfg_data  = $urandom;
  endtask

  function automatic logic [31:0] rec(input int typ, input int tag, input int value);
    return {4'(typ), 1'b0, 7'(tag), 20'(value)};
  endfunction

  task automatic expect_cfg(input logic [31:0] value, input logic [31:0] mask);
    cfg_exp.push_back('{value: value, mask: mask, mandatory: 1'b1});
  endtask

  task automatic cfg_error(input logic [7:0] idx, input int code);
    expect_cfg(rec(T_CFG_ERROR, int'(idx[6:0]), code), 32'hFFFF_FFFF);
    if (code <= 3) cfg_poisoned = 1'b1;
  endtask

  function automatic int set_field(input set_t s, input int f);
    case (f)
      0: return s.low;
      1: return s.high;
      2: return s.window;
      default: return s.period;
    endcase
  endfunction

  // The config rules of doc/vox_fmon.rst, Configuration: the first failing
  // check gives the code.
  task automatic cfg_model(input logic [31:0] word);
    logic [ 7:0] idx = word[31:24];
    logic [23:0] val = word[23:0];
    if (idx[7]) begin
      int f = int'(idx[5:0]);
      bit shadow = idx[6];
      bit is_set = f <= 3;
      bit is_ro = f >= 8'h10 && f <= 8'h12;
      if (!(is_set || (is_ro && !shadow))) cfg_error(idx, 1);
      else if (val != 0) cfg_error(idx, 2);
      else if (is_set)
        expect_cfg(rec(T_READBACK, int'(idx[6:0]), set_field(shadow ? cfg_shadow : cfg_active, f)),
                   32'hFFFF_FFFF);
      else if (f == IDX_STATUS) expect_status(idx);
      else if (f == IDX_LATEST) expect_latest(idx);
      else expect_cfg(rec(T_READBACK, int'(idx[6:0]), commit_count), 32'hFFFF_FFFF);
    end else begin
      case (idx)
        IDX_LOW:
        if (val[23:20] != 0) cfg_error(idx, 2);
        else if (val == 0) cfg_error(idx, 3);
        else cfg_shadow.low = int'(val);
        IDX_HIGH:
        if (val[23:20] != 0 || val == 24'h0F_FFFF) cfg_error(idx, 2);
        else cfg_shadow.high = int'(val);
        IDX_WINDOW:
        if (val[23:16] != 0 || int'(val) > WINDOW_MAX) cfg_error(idx, 2);
        else if (int'(val) < WINDOW_MIN) cfg_error(idx, 3);
        else cfg_shadow.window = int'(val);
        IDX_PERIOD:
        if (val[23:16] != 0) cfg_error(idx, 2);
        else cfg_shadow.period = int'(val);
        IDX_COMMIT:
        if (val != 0) cfg_error(idx, 2);
        else if (cfg_poisoned) begin
          cfg_error(idx, 5);
          cfg_shadow   = cfg_active;
          cfg_poisoned = 1'b0;
        end else if (cfg_shadow.low >= cfg_shadow.high) cfg_error(idx, 6);
        else begin
          cfg_active = cfg_shadow;
          commits_in_flight++;
          ref_pending = 1'b1;
          ref_pending_set = cfg_shadow;
          ref_pending_is_commit = 1'b1;
          ref_pending_from = $time + 8 * T_REF;
        end
        IDX_DISCARD:
        if (val != 0) cfg_error(idx, 2);
        else begin
          cfg_shadow   = cfg_active;
          cfg_poisoned = 1'b0;
        end
        IDX_CLEARCMD:
        if (val != 0) cfg_error(idx, 2);
        else clear_model();
        IDX_SELFTEST:
        if (val != 0) cfg_error(idx, 2);
        else if (model_armed == 0) model_armed = 1;
        default: cfg_error(idx, 1);
      endcase
    end
  endtask

  bit status_steady = 1'b0;  // set by scenarios that read STATUS at steady points
  int n_st_status_checked = 0;

  task automatic expect_status(input logic [7:0] idx);
    logic [19:0] v = '0;
    logic [19:0] m = 20'hF_C000;  // bits 19:14 read 0
    v[2] = cfg_poisoned;
    m[2] = 1'b1;
    // The self-test count once no self-test or rst_ref is in flight.
    if (model_st_count >= 0 && $time > last_st_t + longint'(RT + 8) * T_REF) begin
      v[13:6] = 8'(model_st_count);
      m[13:6] = 8'hFF;
      n_st_status_checked++;
    end
    if (model_fault != UNKNOWN) begin
      v[0] = 1'(model_fault);
      m[0] = 1'b1;
    end
    if (model_in_range != UNKNOWN) begin
      v[1] = 1'(model_in_range);
      m[1] = 1'b1;
    end
    if (status_steady) begin
      v[3]   = 1'b0;
      v[4]   = 1'b1;
      v[5]   = 1'b0;
      m[5:3] = 3'b111;
    end
    expect_cfg(rec(T_READBACK, int'(idx[6:0]), int'(v)), {12'hFFF, m});
  endtask

  task automatic expect_latest(input logic [7:0] idx);
    // The latest count is that of the last boundary; checked only within
    // the limits of a steady clk_sys (its exact value is the counter unit's).
    cexp_t c;
    c.value = rec(T_READBACK, int'(idx[6:0]), 0);
    c.mask = 32'hFFF0_0000;
    c.mandatory = 1'b1;
    cfg_exp.push_back(c);
  endtask

  task automatic clear_model();
    exp_t e = exp_blank(EXP_CLEAR, $time);
    e.clear_ok = model_in_range != 0;
    e.clear_refuse = model_in_range != 1;
    if (model_in_range != 0) begin
      e.vmin = judged_vmin;
      e.vmax = judged_vmax;
      clear_fall_until = $time + 20 * T_REF;
    end
    push_ref(e);
    if (model_in_range == 1) model_fault = 0;
    else if (model_in_range == UNKNOWN && model_fault == 1) model_fault = UNKNOWN;
    n_clears++;
    if (model_in_range == 1) n_clear_accept_expected++;
    if (model_in_range == 0) n_clear_refuse_expected++;
  endtask
  int n_clears = 0;
  int n_clear_accept_expected = 0;
  int n_clear_refuse_expected = 0;

  // ------------------------------------------------------------------ scenario helpers
  task automatic wait_ref(input int n);
    repeat (n) @(posedge clk_ref);
  endtask

  // Wait for a point mid-window where a command can be taken and judged
  // against known windows: well after the last boundary's timeout and well
  // before the next boundary.
  task automatic wait_mid_window();
    longint extra = rand_range(0, 2);
    forever begin
      @(posedge clk_ref);
      if (!rst_ref && win_open && closed_q.size() == 0 && $time >= last_boundary_t + longint'(H_FAST + 4) * T_REF
          && next_boundary_t >= $time + (12 + extra) * T_REF && sys_mode == SYS_RUN && !rst_sys)
        break;
    end
    #(extra * T_REF);
  endtask

  task automatic wait_windows(input int n);
    int target = n_boundaries + n;
    while (n_boundaries < target) @(posedge clk_ref);
  endtask

  task automatic command(input int idx);
    wait_mid_window();
    cfg_send({8'(idx), 24'h0});
  endtask

  task automatic set_clock(input real ratio, input int jitter_units);
    sys_half = half_for(ratio);
    sys_jitter_units = jitter_units;
  endtask

  task automatic pulse_rst_sys(input int cycles);
    @(posedge clk_sys);
    #1;
    rst_sys = 1'b1;
    dist_s.push_back($time);
    dist_e.push_back(NEVER);
    open_dist = dist_s.size() - 1;
    sysrst_s.push_back($time);
    sysrst_e.push_back(NEVER);
    sysrst_half.push_back(sys_half);
    // Records on their way to m_evt are cleared by rst_sys.
    foreach (ref_exp[i]) ref_exp[i].mandatory = 1'b0;
    foreach (cfg_exp[i]) cfg_exp[i].mandatory = 1'b0;
    foreach (commit_exp[i]) commit_exp[i].mandatory = 1'b0;
    repeat (cycles) @(posedge clk_sys);
    #1;
    rst_sys = 1'b0;
    sysrst_e[sysrst_e.size()-1] = $time;
    cfg_active = PARAM_SET;
    cfg_shadow = PARAM_SET;
    cfg_poisoned = 1'b0;
    commit_count = 0;
    commits_in_flight = 0;
    // Resets: after rst_sys cfg_ctrl resyncs the parameter set, applied at
    // a boundary once the command bundle has carried it.
    ref_pending = 1'b1;
    ref_pending_set = PARAM_SET;
    ref_pending_is_commit = 1'b0;
    ref_pending_from = $time + 8 * T_REF;
    // The record FIFO's write side leaves reset a few clk_ref cycles later.
    dist_e[open_dist] = $time + 6 * T_REF;
    hold_records_optional($time + 8 * T_REF);
  endtask

  // Expectations written up to t may be lost with the FIFO's write side.
  longint records_optional_until = -1;
  task automatic hold_records_optional(input longint t);
    records_optional_until = t;
  endtask
  always @(posedge clk_ref) begin
    if ($time <= records_optional_until)
      foreach (ref_exp[i]) if (ref_exp[i].t <= records_optional_until) ref_exp[i].mandatory = 1'b0;
  end

  task automatic pulse_rst_ref(input int cycles);
    @(posedge clk_ref);
    #1;
    rst_ref = 1'b1;
    repeat (cycles) @(posedge clk_ref);
    #1;
    rst_ref = 1'b0;
  endtask

  task automatic stop_clock(input int mode);
    sys_mode = mode;
    dist_s.push_back($time);
    dist_e.push_back(NEVER);
    open_dist = dist_s.size() - 1;
    wait (sys_stopped_at != NEVER);
  endtask

  task automatic start_clock();
    sys_mode = SYS_RUN;
    dist_e[open_dist] = $time + 4 * T_SYS_NOM;
    wait (sys_stopped_at == NEVER);
  endtask

  // ------------------------------------------------------------------ scenarios
  int  fig_windows_in_band = 0;
  real fig_fault_latency_max = 0.0;
  int  fig_fault_events = 0;
  int  fig_fault_missed = 0;
  real fig_loss_latency_max = 0.0;
  int  fig_loss_events = 0;
  int  fig_loss_missed = 0;
  int  fig_loss_after_resume = 0;

  task automatic scenario_range();
    // Nominal and +-4 %, with and without jitter, at random phases; the
    // frequency changes mid-window too.
    real ratios[5] = '{1.0, 1.04, 0.96, 1.0, 1.0};
    status_steady = 1'b0;
    for (int phase = 0; phase < 10; phase++) begin
      real ratio = (phase < 5) ? ratios[phase] : 0.96 + 0.08 * real'($urandom_range(
          0, 1000
      )) / 1000.0;
      set_clock(ratio, (phase % 2 == 1) ? int'($urandom_range(10, 60)) : 0);
      ref_jitter_units = (phase % 3 == 2) ? int'($urandom_range(10, 100)) : 0;
      wait_ref(int'($urandom_range(1, P_WINDOW)));
      for (int i = 0; i < 6; i++) begin
        wait_mid_window();
        cfg_send({8'h90, 24'h0});
        cfg_send({8'h91, 24'h0});
        wait_windows(int'($urandom_range(1, 8)));
      end
      if (fault !== 1'b0) fail($sformatf("fault at ratio %f", ratio));
    end
    while (n_judged_in_band < 510) begin
      set_clock(0.96 + 0.08 * real'($urandom_range(0, 1000)) / 1000.0, int'($urandom_range(0, 60)));
      wait_windows(int'($urandom_range(1, 8)));
    end
  endtask

  task automatic scenario_fault();
    real bad[4] = '{1.06, 0.94, 2.0, 0.5};
    for (int ev = 0; ev < 8; ev++) begin
      real ratio = bad[(ev+seed)%4];
      longint t_change;
      longint limit;
      set_clock(1.0, int'($urandom_range(0, 40)));
      wait_windows(3);
      wait_ref(int'($urandom_range(0, P_WINDOW - 1)));
      #(rand_range(0, T_REF / 2) * 2);
      t_change = $time;
      set_clock(ratio, int'($urandom_range(0, 40)));
      limit = t_change + longint'(2 * P_WINDOW + H_FAST) * T_REF;
      while (fault !== 1'b1 && $time <= limit + 4 * T_REF) @(posedge clk_ref);
      fig_fault_events++;
      if (fault === 1'b1) begin
        real lat = real'(fault_rise_t - t_change) / real'(T_REF);
        if (lat > fig_fault_latency_max) fig_fault_latency_max = lat;
        if (fault_rise_t > limit) begin
          fig_fault_missed++;
          fail($sformatf("ratio %f: fault %f clk_ref cycles after the change", ratio, lat));
        end
      end else begin
        fig_fault_missed++;
        fail($sformatf("ratio %f: no fault", ratio));
      end
      // CLEAR after a bad window: refused, fault stays.
      wait_windows(1);
      command(IDX_CLEARCMD);
      wait_ref(20);
      if (fault !== 1'b1) fail("fault fell after a refused CLEAR");
      // Back in range: one good window, then CLEAR is accepted.
      set_clock(1.0, 0);
      wait_windows(3);
      command(IDX_CLEARCMD);
      wait_ref(20);
      if (fault !== 1'b0) fail("CLEAR after a good window left fault set");
    end
  endtask

  task automatic scenario_stop();
    for (int ev = 0; ev < 8; ev++) begin
      int mode = (ev % 2 == 0) ? SYS_STOP_HIGH : SYS_STOP_LOW;
      longint t_last;
      longint limit;
      int stop_windows = int'($urandom_range(1, 7));
      int fifo_before;
      set_clock(1.0, int'($urandom_range(0, 40)));
      wait_windows(3);
      wait_ref(int'($urandom_range(0, P_WINDOW - 1)));
      #(rand_range(0, T_REF / 2) * 2);
      stop_clock(mode);
      t_last = sys_stopped_at;
      limit  = t_last + longint'(P_WINDOW + RT + 4) * T_REF;
      while (fault !== 1'b1 && $time <= limit + 2 * T_REF) @(posedge clk_ref);
      fig_loss_events++;
      if (fault === 1'b1 && fault_rise_t <= limit) begin
        real lat = real'(fault_rise_t - t_last) / real'(T_REF);
        if (lat > fig_loss_latency_max) fig_loss_latency_max = lat;
      end else begin
        fig_loss_missed++;
        fail($sformatf("stop %0d: no fault by %0t (last edge %0t)", mode, limit, t_last));
      end
      if (clk_sys !== (mode == SYS_STOP_HIGH) || sys_stopped_at == NEVER)
        fail("clk_sys did not stay stopped");
      // Stay stopped for more windows: the records wait (and overflow).
      lost_expected_possible = 1'b1;
      wait_windows(stop_windows);
      wait_ref(int'($urandom_range(0, P_WINDOW - 1)));
      fifo_before = n_records;
      start_clock();
      wait_ref(RT + 4);
      if (n_records == fifo_before) fail("no record delivered after clk_sys returned");
      else fig_loss_after_resume++;
      wait_windows(3);
      command(IDX_CLEARCMD);
      wait_ref(20);
      if (fault !== 1'b0) fail("CLEAR after the clock returned left fault set");
    end
  endtask

  // A set around the current clk_sys count: in range, out of range or with
  // a limit inside the count's band, and a WINDOW to go with it.
  task automatic random_commit(output set_t s);
    int w = int'($urandom_range(WINDOW_MIN, 400));
    int e = w * SPR;
    int pick = int'($urandom_range(0, 5));
    if ($urandom_range(0, 9) == 0) w = WINDOW_MIN + int'($urandom_range(0, 3));
    e = w * SPR;
    case (pick)
      0, 1, 2: begin
        s.low  = e - int'($urandom_range(3, e / 8 + 3));
        s.high = e + int'($urandom_range(3, e / 8 + 3));
      end
      3: begin
        s.low  = e + int'($urandom_range(3, 40));
        s.high = s.low + int'($urandom_range(1, 200));
      end
      4: begin
        s.high = e - int'($urandom_range(3, 40));
        s.low  = s.high - int'($urandom_range(1, 200));
      end
      default: begin
        s.low  = e - int'($urandom_range(0, 2));
        s.high = e + int'($urandom_range(0, 2));
      end
    endcase
    if (s.low < 1) s.low = 1;
    if (s.high <= s.low) s.high = s.low + 1;
    s.window = w;
  endtask

  task automatic commit_set(input set_t s);
    wait_mid_window();
    cfg_send({IDX_LOW[7:0], 4'h0, 20'(s.low)});
    cfg_send({IDX_HIGH[7:0], 4'h0, 20'(s.high)});
    cfg_send({IDX_WINDOW[7:0], 8'h0, 16'(s.window)});
    if (s.period != cfg_shadow.period) cfg_send({IDX_PERIOD[7:0], 8'h0, 16'(s.period)});
    cfg_send({8'hC0, 24'h0});
    cfg_send({8'hC1, 24'h0});
    cfg_send({8'hC2, 24'h0});
    wait_mid_window();
    cfg_send({IDX_COMMIT[7:0], 24'h0});
    cfg_send({8'h80, 24'h0});
    cfg_send({8'h82, 24'h0});
    while (commits_in_flight > 0) @(posedge clk_ref);
  endtask

  task automatic scenario_commit();
    for (int ev = 0; ev < 14; ev++) begin
      set_t s;
      random_commit(s);
      commit_set(s);
      wait_windows(int'($urandom_range(2, 4)));
      wait_mid_window();
      cfg_send({8'h92, 24'h0});
      if (fault === 1'b1) begin
        // Back to an in-range set, then CLEAR.
        s.window = int'($urandom_range(WINDOW_MIN + 40, 300));
        s.low = s.window * SPR - 50;
        s.high = s.window * SPR + 50;
        commit_set(s);
        wait_windows(2);
        command(IDX_CLEARCMD);
        wait_ref(20);
      end
    end
    s_default_back();
  endtask

  task automatic s_default_back();
    commit_set(PARAM_SET);
    wait_windows(2);
    command(IDX_CLEARCMD);
    wait_ref(20);
    if (fault !== 1'b0) fail("fault after returning to the parameter set");
  endtask

  int n_selftests = 0;
  task automatic scenario_selftest();
    for (int ev = 0; ev < 6; ev++) begin
      case (ev % 3)
        0: set_clock(1.0, 10);
        1: set_clock(2.0, 0);  // HIGH window with the self-test
        default: set_clock(0.5, 0);  // LOW window with the self-test
      endcase
      wait_windows(2);
      command(IDX_SELFTEST);
      n_selftests++;
      if (ev == 3)
        cfg_send({IDX_SELFTEST[7:0], 24'h0});  // a second one while armed changes nothing
      wait_windows(2);
      if (ev % 3 == 0 && fault !== 1'b0) fail("passing self-test raised fault");
      set_clock(1.0, 0);
      wait_windows(3);
      command(IDX_CLEARCMD);
      wait_ref(20);
    end
    // Armed across a stopped clock: LOSS leaves it armed.
    command(IDX_SELFTEST);
    stop_clock(SYS_STOP_LOW);
    wait_windows(2);
    start_clock();
    wait_windows(3);
    command(IDX_CLEARCMD);
    wait_ref(20);
  endtask

  localparam int RESET_EVENTS = 12;
  int n_recoveries = 0;
  task automatic scenario_reset();
    set_t s;
    for (int ev = 0; ev < RESET_EVENTS; ev++) begin
      wait_windows(2);
      wait_ref(int'($urandom_range(0, P_WINDOW - 1)));
      case (ev % 6)
        0: begin
          pulse_rst_ref(int'($urandom_range(RST_MIN, 20)));
          wait_ref(2);
          if (fault !== 1'b1) fail("fault low after rst_ref");
        end
        1: pulse_rst_sys(int'($urandom_range(RST_MIN, 40)));
        4: begin
          // Overlapping resets, rst_sys first: rst_ref rises while rst_sys
          // holds, and ends before or after it.
          fork
            pulse_rst_sys(int'($urandom_range(2, 30)) * SPR);
            begin
              wait_ref(1);
              pulse_rst_ref(int'($urandom_range(RST_MIN, 40)));
            end
          join
          wait_ref(2);
          if (fault !== 1'b1) fail("fault low after overlapping rst_sys then rst_ref");
        end
        5: begin
          // Overlapping resets, rst_ref first: rst_sys rises while rst_ref
          // holds, and ends before or after it.
          fork
            pulse_rst_ref(int'($urandom_range(RST_MIN + 4, 30)));
            begin
              wait_ref(int'($urandom_range(1, 3)));
              pulse_rst_sys(int'($urandom_range(RST_MIN, 60 * SPR)));
            end
          join
          wait_ref(2);
          if (fault !== 1'b1) fail("fault low after overlapping rst_ref then rst_sys");
        end
        2: begin
          // A bad clock, then rst_ref: fault stays high (fail-safe) until
          // the CLEAR after an in-range window.
          set_clock(2.0, 0);
          wait_windows(3);
          if (fault !== 1'b1) fail("no fault at 2x");
          set_clock(1.0, 0);
          pulse_rst_ref(int'($urandom_range(RST_MIN, 20)));
          wait_ref(2);
          if (fault !== 1'b1) fail("fault low after rst_ref");
        end
        3: begin
          // rst_sys across a boundary for longer than the timeout: LOSS.
          pulse_rst_sys(P_WINDOW * SPR + int'($urandom_range(0, 2000)));
        end
        default: ;
      endcase
      wait_windows(3);
      command(IDX_CLEARCMD);
      wait_ref(20);
      if (fault !== 1'b0) fail("fault set after recovery from a reset");
      else n_recoveries++;
    end
    // rst_ref with a committed set: the resync brings it back.
    s.window = 200;
    s.low = 200 * SPR - 100;
    s.high = 200 * SPR + 100;
    commit_set(s);
    wait_windows(2);
    pulse_rst_ref(6);
    wait_windows(4);
    if (ref_active.window != 200) fail("model lost the committed set");
    wait_mid_window();
    status_steady = 1'b1;
    cfg_send({8'h90, 24'h0});
    status_steady = 1'b0;
    // rst_sys mid-window with the committed set: both return to the parameters.
    wait_mid_window();
    pulse_rst_sys(8);
    ref_pending = 1'b1;
    ref_pending_set = PARAM_SET;
    ref_pending_is_commit = 1'b0;
    ref_pending_from = $time;
    wait_windows(4);
    command(IDX_CLEARCMD);
    wait_ref(20);
  endtask

  // Records refused while rst_sys holds the record FIFO's write side in
  // reset (Events): a LOSS (rst_sys held across a boundary and its timeout),
  // two LOSSes, a RESTART (rst_ref inside the rst_sys hold), or a LOSS and
  // then clk_sys stopped just after the release, so that the next record is
  // a LOSS too; the first record written after the write side leaves reset
  // carries lost.
  localparam int FIFO_RESET_EVENTS = 12;
  task automatic scenario_fifo_reset();
    for (int ev = 0; ev < FIFO_RESET_EVENTS; ev++) begin
      int hold;
      set_clock(1.0, int'($urandom_range(0, 20)));
      wait_windows(2);
      wait_mid_window();
      case (ev % 4)
        0, 3: hold = (P_WINDOW + RT + int'($urandom_range(10, 100))) * SPR;
        1: hold = (2 * P_WINDOW + RT + int'($urandom_range(10, 100))) * SPR;
        default: hold = int'($urandom_range(40, 100)) * SPR;
      endcase
      if (ev % 4 == 2)
        fork
          pulse_rst_sys(hold);
          begin
            wait_ref(int'($urandom_range(6, 12)));
            pulse_rst_ref(int'($urandom_range(RST_MIN, 10)));
          end
        join
      else pulse_rst_sys(hold);
      if (fault !== 1'b1) fail("fault low after a LOSS or rst_ref during rst_sys");
      if (ev % 4 == 3) begin
        // A few clk_sys edges carry the release to the FIFO's write side.
        repeat (int'($urandom_range(8, 20))) @(posedge clk_sys);
        stop_clock(SYS_STOP_LOW);
        wait_windows(2);
        start_clock();
      end
      // The next records: the CLEAR's, after a judged in-range window.
      wait_windows(3);
      command(IDX_CLEARCMD);
      wait_ref(20);
      if (fault !== 1'b0) fail("CLEAR after the FIFO's write-side reset left fault set");
    end
  endtask

  // Periodic self-test (SELFTEST_PERIOD, Self-test): committed with a set;
  // a self-test every SELFTEST_PERIOD judged windows with the same record as
  // a commanded one, a commanded SELFTEST counting as the periodic one, the
  // STATUS self-test count, 0 off, and the field's rejects.
  task automatic scenario_periodic();
    int   periods[6] = '{3, 1, 5, 2, 0, 4};
    set_t s;
    // Rejects: SELFTEST_PERIOD above 65535 (code 2), then DISCARD.
    wait_mid_window();
    cfg_send({IDX_PERIOD[7:0], 24'h01_0000});
    cfg_send({8'hC3, 24'h0});
    cfg_send({IDX_PERIOD[7:0], 24'hFF_FFFF});
    cfg_send({8'h83, 24'h1});
    cfg_send({8'h41, 24'h0});
    cfg_send({IDX_PERIOD[7:0], 24'h00_FFFF});
    cfg_send({8'hC3, 24'h0});
    cfg_send({8'h41, 24'h0});
    foreach (periods[i]) begin
      s = PARAM_SET;
      s.period = periods[i];
      commit_set(s);
      cfg_send({8'h83, 24'h0});
      for (int j = 0; j < 4; j++) begin
        wait_windows(int'($urandom_range(2, 5)));
        wait_mid_window();
        cfg_send({8'h90, 24'h0});
        if (j == 1) begin
          // A commanded SELFTEST beside the periodic one.
          command(IDX_SELFTEST);
          n_selftests++;
        end
        if (j == 2 && i % 2 == 1) begin
          // A HIGH window under the periodic self-test.
          set_clock(2.0, 0);
          wait_windows(2);
          set_clock(1.0, 0);
          wait_windows(2);
          command(IDX_CLEARCMD);
        end
      end
      wait_windows(2);
      wait_mid_window();
      cfg_send({8'h90, 24'h0});
    end
    // rst_ref restarts the count (STATUS 0) and the period (the parameter).
    pulse_rst_ref(6);
    wait_windows(4);
    wait_mid_window();
    cfg_send({8'h90, 24'h0});
    command(IDX_CLEARCMD);
    wait_ref(20);
    s_default_back();
  endtask

  int n_bp_records = 0;
  task automatic scenario_backpressure();
    lost_expected_possible = 1'b1;
    set_clock(2.0, 0);  // a HIGH record every window
    for (int ev = 0; ev < 6; ev++) begin
      sink_ready_pct = int'($urandom_range(5, 60));
      fork
        begin
          for (int i = 0; i < 30; i++) cfg_send({8'h80 + 8'($urandom_range(0, 2)), 24'h0});
        end
        begin
          wait_windows(1);
          sink_hold = 1'b1;
          wait_windows(int'($urandom_range(5, 9)));
          sink_hold = 1'b0;
        end
      join
      wait_windows(2);
    end
    sink_ready_pct = 100;
    set_clock(1.0, 0);
    wait_windows(3);
    command(IDX_CLEARCMD);
    wait_ref(20);
  endtask

  real fig_cfg_rate = 0.0;
  task automatic scenario_config();
    logic [31:0] words[$];
    // Every error code, directed.
    status_steady = 1'b1;
    words = '{
        32'h0500_0000,  // 1: unknown index
        32'h1000_0000,  // 1: write of STATUS
        32'h1100_0001,  // 1: write of the latest count
        32'h1200_0000,  // 1: write of the commit count
        32'hD000_0000,  // 1: shadow READ of STATUS
        32'hD200_0000,  // 1: shadow READ of the commit count
        32'h8400_0000,  // 1: READ of an unknown field
        32'h0301_0000,  // 2: SELFTEST_PERIOD above 65535
        32'h4400_0000,  // 1: unknown command
        32'hFF00_0000,  // 1: unknown READ
        32'h0010_0000,  // 2: LOW with a bit above the field
        32'h010F_FFFF,  // 2: HIGH of 2^20 - 1
        32'h0201_0000,  // 2: WINDOW above the field
        32'h4000_0001,  // 2: COMMIT with a value
        32'h4100_0100,  // 2: DISCARD with a value
        32'h4200_0001,  // 2: CLEAR with a value
        32'h4300_8000,  // 2: SELFTEST with a value
        32'h8000_0001,  // 2: READ with a value
        32'h0000_0000,  // 3: LOW 0
        32'h0200_0017,  // 3: WINDOW below RESP_TIMEOUT + 8
        32'h9000_0000,  // STATUS: poisoned
        32'h4000_0000,  // 5: COMMIT while poisoned
        32'h9000_0000,  // STATUS: poison cleared
        32'h0000_1000,  // LOW 4096
        32'h0100_1000,  // HIGH 4096
        32'h4000_0000,  // 6: limits crossed, no poison
        32'hC000_0000,
        32'hC100_0000,
        32'h0100_1001,  // HIGH 4097: LOW < HIGH now
        32'h4100_0000,  // DISCARD: shadow back to active
        32'hC000_0000,
        32'hC100_0000,
        32'hC200_0000,
        32'h0200_0018,  // WINDOW 24 (minimum): accepted into the shadow
        32'h0200_FFFF,  // WINDOW 65535 (maximum)
        32'h010F_FFFE,  // HIGH 2^20 - 2
        32'h0000_0001,  // LOW 1
        32'hC000_0000,
        32'hC100_0000,
        32'hC200_0000,
        32'h4100_0000,
        32'h9000_0000,
        32'h9200_0000
    };
    wait_windows(2);
    foreach (words[i]) begin
      wait_mid_window();
      cfg_send(words[i]);
    end
    // CLEAR refused (code 7) after a bad window, accepted after a good one.
    set_clock(2.0, 0);
    wait_windows(3);
    command(IDX_CLEARCMD);
    set_clock(1.0, 0);
    wait_windows(3);
    command(IDX_CLEARCMD);
    wait_ref(20);
    // Random words: mostly the fields and READs, some of every other kind.
    status_steady = 1'b0;
    for (int i = 0; i < 300; i++) begin
      logic [31:0] w;
      int pick = int'($urandom_range(0, 9));
      case (pick)
        0: w = {8'h00, 4'h0, 20'(3000 + $urandom_range(0, 1600))};
        1: w = {8'h01, 4'h0, 20'(3000 + $urandom_range(0, 1600))};
        2: w = {8'h02, 8'h0, 16'($urandom_range(200, 300))};
        3: w = {8'h80 | 8'($urandom_range(0, 3)) | ($urandom_range(0, 1) ? 8'h40 : 8'h00), 24'h0};
        4: w = {8'h41, 24'h0};
        5: w = {8'($urandom), 24'($urandom)};
        6: w = {8'h00 | 8'($urandom_range(0, 3)), 24'($urandom) & 24'h1F_FFFF};
        7: w = {8'h92, 24'h0};
        8: w = {8'hD0 | 8'($urandom_range(0, 3)), 24'h0};
        default: w = {8'h80 | 8'($urandom_range('h10, 'h12)), 24'h0};
      endcase
      // Commands (COMMIT, CLEAR, SELFTEST) only through the timed paths.
      if (w[31:24] == 8'h40 || w[31:24] == 8'h42 || w[31:24] == 8'h43) w[31:24] = 8'h41;
      cfg_send(w);
    end
    cfg_send({8'h41, 24'h0});
    // Throughput: writes back to back while no record waits.
    begin
      int accepted = 0;
      int cycles_n = 0;
      idle_pct = 0;
      @(posedge clk_sys);
      #1;
      s_cfg_valid = 1'b1;
      s_cfg_data  = {8'h00, 4'h0, 20'(P_LOW)};
      for (int i = 0; i < 400; i++) begin
        @(posedge clk_sys);
        cycles_n++;
        if (s_cfg_ready) accepted++;
      end
      #1;
      s_cfg_valid = 1'b0;
      cfg_shadow.low = P_LOW;
      fig_cfg_rate = real'(accepted) / real'(cycles_n);
      idle_pct = 30;
    end
  endtask

  // ------------------------------------------------------------------ command order and COMMIT acknowledge
  // Observed only (the expected values come from the specification): the
  // command bundle's source side (cfg_ctrl to the bundle) and cfg_ctrl's
  // record register. Command word layout (Bundle handshake): [19:0] LOW,
  // [39:20] HIGH, [55:40] WINDOW, [57:56] command, [73:58] SELFTEST_PERIOD.
  localparam int CMD_SETTINGS = 0;
  localparam int CMD_CLEAR = 1;
  localparam int CMD_SELFTEST = 2;

  function automatic logic [73:0] cmd_word(input int code, input set_t s);
    return {16'(s.period), 2'(code), 16'(s.window), 20'(s.high), 20'(s.low)};
  endfunction

  function automatic string cmd_str(input logic [73:0] w);
    return $sformatf(
        "code %0d LOW %0d HIGH %0d WINDOW %0d PERIOD %0d",
        w[57:56],
        w[19:0],
        w[39:20],
        w[55:40],
        w[73:58]
    );
  endfunction

  // A send is valid and s_ready high in the cycle before a clk_sys edge
  // outside rst_sys; the command ends in the first later cycle with s_ready
  // high (end_t: the edge that closes that cycle).
  typedef struct {
    longint t;
    logic [73:0] data;
    longint end_t;
  } cmd_send_t;
  cmd_send_t cmd_log[$];
  bit cmd_log_on = 1'b0;
  // The first cycle with s_ready high at or after ready_watch_from.
  longint ready_watch_from = NEVER;
  longint ready_seen_t = -1;

  // COMMIT acknowledge: 1 the COMMIT's send is awaited, 2 its end, 3 the
  // first cycle from its end with the record register empty, 4 the COMMIT
  // record must have entered at the edge that closed that cycle, 5 entered
  // there, 6 not entered there (its late entry is still timed).
  int ack_phase = 0;
  logic [73:0] ack_word;
  logic [31:0] ack_rec;
  longint ack_send_t = -1;
  longint ack_end_t = -1;
  longint ack_free_t = -1;
  longint ack_entry_t = -1;
  bit ack_free_while_busy = 1'b0;
  longint ack_evt_commit_t = -1;
  longint ack_evt_read_t = -1;
  logic prev_rec_valid = 1'b0;
  logic prev_rec_taken = 1'b0;
  // Records seen on m_evt while the command log runs (their order and
  // timing are the scoreboard's), and the last READBACK of the latest count.
  int n_evt_clear_refused = 0;
  int n_evt_selftest = 0;
  int evt_latest = -1;
  longint prev_sys_edge_t = 0;

  always @(posedge clk_sys) begin
    logic send;
    logic ready;
    logic rec_valid;
    logic [31:0] rec_data;
    logic entered;
    ready = u_dut.cmd_sys_ready;
    send = !rst_sys && u_dut.cmd_sys_valid === 1'b1 && ready === 1'b1;
    rec_valid = u_dut.cfg_rec_valid;
    rec_data = u_dut.cfg_rec_data;
    entered = rec_valid && (!prev_rec_valid || prev_rec_taken);
    if (!rst_sys && ready === 1'b1 && $time >= ready_watch_from && ready_seen_t < 0)
      ready_seen_t = $time;
    if (!rst_sys && ready === 1'b1 && cmd_log.size() > 0 && cmd_log[cmd_log.size()-1].end_t < 0
        && $time > cmd_log[cmd_log.size()-1].t)
      cmd_log[cmd_log.size()-1].end_t = $time;
    if (send && cmd_log_on) cmd_log.push_back('{t: $time, data: u_dut.cmd_sys_data, end_t: -1});
    if (!rst_sys) begin
      if (ack_phase == 4) begin
        if (entered && rec_data == ack_rec) begin
          ack_entry_t = ack_free_t;
          ack_phase   = 5;
        end else begin
          fail($sformatf(
               "COMMIT record %08h not in the record register at the first free edge %0t after its command ended at %0t (register %s %08h, s_ready %b)",
               ack_rec,
               ack_free_t,
               ack_end_t,
               rec_valid ? "holds" : "empty",
               rec_data,
               ready
               ));
          ack_phase = 6;
        end
      end else if (ack_phase == 6 && entered && rec_data == ack_rec) begin
        ack_entry_t = prev_sys_edge_t;
        $display("INFO t=%0t COMMIT record %08h entered %0t ps after the first free edge %0t",
                 $time, ack_rec, ack_entry_t - ack_free_t, ack_free_t);
        ack_phase = 7;
      end
      if (ack_phase == 3 && entered)
        fail($sformatf(
             "record %08h entered the record register ahead of the COMMIT record %08h (command ended at %0t)",
             rec_data,
             ack_rec,
             ack_end_t
             ));
      if (ack_phase == 2 && $time > ack_send_t && ready === 1'b1) begin
        ack_end_t = $time;
        ack_phase = 3;
      end
      if (ack_phase == 3 && !rec_valid) begin
        ack_free_t = $time;
        ack_free_while_busy = !ready;
        ack_phase = 4;
      end
      if (ack_phase == 1 && send) begin
        string got = cmd_str(u_dut.cmd_sys_data);
        string exp_word = cmd_str(ack_word);
        if (u_dut.cmd_sys_data != ack_word)
          fail($sformatf("first command word after the COMMIT: %s, expected %s", got, exp_word));
        ack_send_t = $time;
        ack_phase  = 2;
      end
      if (m_evt_valid && m_evt_ready && cmd_log_on) begin
        if (m_evt_data[31:28] == 4'(T_CFG_ERROR) && m_evt_data[19:0] == CODE_CLEAR_REFUSED)
          n_evt_clear_refused++;
        if (m_evt_data[31:28] == 4'(T_SELFTEST)) n_evt_selftest++;
        if (m_evt_data[31:28] == 4'(T_READBACK) && m_evt_data[26:20] == 7'(IDX_LATEST))
          evt_latest = int'(m_evt_data[19:0]);
      end
      if (ack_phase >= 2 && m_evt_valid && m_evt_ready) begin
        if (m_evt_data[31:28] == 4'(T_COMMIT) && ack_evt_commit_t < 0) ack_evt_commit_t = $time;
        if (m_evt_data[31:28] == 4'(T_READBACK) && m_evt_data[26:20] == 7'(IDX_COMMITS)
            && ack_evt_read_t < 0)
          ack_evt_read_t = $time;
      end
    end
    prev_rec_valid  = !rst_sys && rec_valid;
    prev_rec_taken  = rec_valid && u_dut.cfg_rec_ready;
    prev_sys_edge_t = $time;
  end

  // Wait for a point mid-window with at least n clk_ref cycles to the next
  // boundary.
  task automatic wait_room(input int n);
    do wait_mid_window(); while (next_boundary_t < $time + longint'(n) * T_REF);
  endtask

  // An in-range set at the nominal clk_sys whose WINDOW differs from
  // avoid's by at least 10, so that a window of either length is out of the
  // other set's limits.
  task automatic in_range_set(input set_t avoid, output set_t s);
    int e;
    do
      s.window = int'($urandom_range(60, 300));
    while (s.window > avoid.window - 10 && s.window < avoid.window + 10);
    e = s.window * SPR;
    s.low = e - int'($urandom_range(20, 80));
    s.high = e + int'($urandom_range(20, 80));
    s.period = int'($urandom_range(0, 4));
  endtask

  task automatic write_shadow(input set_t s);
    cfg_send({IDX_LOW[7:0], 4'h0, 20'(s.low)});
    cfg_send({IDX_HIGH[7:0], 4'h0, 20'(s.high)});
    cfg_send({IDX_WINDOW[7:0], 8'h0, 16'(s.window)});
    cfg_send({IDX_PERIOD[7:0], 8'h0, 16'(s.period)});
  endtask

  // Pipeline and ready, Resets, Bundle handshake: once the command bundle
  // is back after the rst_ref released at t_rel (the first cycle with
  // s_ready high from then), the first word sent is the due resync (command
  // 0 with the active set), and the user command goes once, only after that
  // resync has ended; any other word from t_start on is that same resync.
  // Returns the number of resyncs sent from t_start to t_rel (in flight at
  // the rst_ref and dropped by it).
  int n_order_checks = 0;
  int n_order_first_ok = 0;
  int n_order_after_ok = 0;
  int n_order_extra_resyncs = 0;
  longint fig_order_return_max = 0;
  task automatic check_resync_order(input longint t_start, input longint t_rel,
                                    input set_t resync_set, input logic [73:0] user_word,
                                    input string what, output int n_before);
    logic [73:0] resync_word = cmd_word(CMD_SETTINGS, resync_set);
    int first = -1;
    int user = -1;
    int n_user = 0;
    n_before = 0;
    foreach (cmd_log[i]) begin
      string got = cmd_str(cmd_log[i].data);
      if (cmd_log[i].t <= t_start) continue;
      if (cmd_log[i].data == user_word) begin
        n_user++;
        if (user < 0) user = i;
      end else if (cmd_log[i].data != resync_word)
        fail($sformatf(
             "%s: command word %s sent at %0t, neither the resync nor the command",
             what,
             got,
             cmd_log[i].t
             ));
      if (cmd_log[i].t <= t_rel && cmd_log[i].data == resync_word) n_before++;
      if (cmd_log[i].t > t_rel && first < 0) first = i;
    end
    n_order_checks += 3;
    if (first < 0)
      fail($sformatf("%s: no command word sent after rst_ref's release at %0t", what, t_rel));
    else if (cmd_log[first].data != resync_word) begin
      string got = cmd_str(cmd_log[first].data);
      string exp_word = cmd_str(resync_word);
      fail($sformatf(
           "%s: first command word after the bundle's return (rst_ref released %0t, s_ready high %0t) sent at %0t is %s, expected the resync %s",
           what,
           t_rel,
           ready_seen_t,
           cmd_log[first].t,
           got,
           exp_word
           ));
    end else begin
      n_order_first_ok++;
      if (ready_seen_t >= 0 && cmd_log[first].t - ready_seen_t > fig_order_return_max)
        fig_order_return_max = cmd_log[first].t - ready_seen_t;
    end
    if (n_user != 1)
      fail($sformatf("%s: command %s sent %0d times", what, cmd_str(user_word), n_user));
    else if (first >= 0 && cmd_log[first].data == resync_word) begin
      if (user < first)
        fail($sformatf(
             "%s: command sent at %0t, before the resync of %0t",
             what,
             cmd_log[user].t,
             cmd_log[first].t
             ));
      else if (cmd_log[first].end_t < 0 || cmd_log[user].t < cmd_log[first].end_t)
        fail($sformatf(
             "%s: command sent at %0t, before the resync sent at %0t ended (%0t)",
             what,
             cmd_log[user].t,
             cmd_log[first].t,
             cmd_log[first].end_t
             ));
      else begin
        n_order_after_ok++;
        n_order_extra_resyncs += user - first - 1;
      end
    end
  endtask

  localparam int ORDER_REPS_PER_KIND = 4;
  localparam set_t ORDER_BASE_SET = '{low: 1550, high: 1650, window: 100, period: 0};
  int n_order_reps = 0;
  int n_order_kind[4] = '{0, 0, 0, 0};
  int n_order_dropped = 0;
  int n_order_commits_applied = 0;
  int n_order_window_ok = 0;
  int n_order_fault_cleared = 0;

  // A user command waiting while the due resync is in flight, and a second
  // rst_ref that drops that resync (Resets: user commands wait while a
  // resync is due). kind 0 COMMIT, 1 CLEAR, 2 SELFTEST.
  task automatic order_after_rst_ref(input int kind);
    set_t old_set;
    set_t new_set;
    longint t_rel1;
    longint t_rel2;
    logic [73:0] user_word;
    int idx;
    int nb;
    int n_before;
    int guard;
    string what;
    commit_set(ORDER_BASE_SET);
    if (kind == 0) begin
      in_range_set(ORDER_BASE_SET, new_set);
      wait_mid_window();
      write_shadow(new_set);
    end
    wait_windows(2);
    wait_ref(int'($urandom_range(0, ORDER_BASE_SET.window - 1)));
    old_set = cfg_active;
    case (kind)
      0: begin
        idx = IDX_COMMIT;
        user_word = cmd_word(CMD_SETTINGS, new_set);
        what = "COMMIT after rst_ref";
      end
      1: begin
        idx = IDX_CLEARCMD;
        user_word = cmd_word(CMD_CLEAR, old_set);
        what = "CLEAR after rst_ref";
      end
      default: begin
        idx = IDX_SELFTEST;
        user_word = cmd_word(CMD_SELFTEST, old_set);
        what = "SELFTEST after rst_ref";
      end
    endcase
    cmd_log.delete();
    pulse_rst_ref(int'($urandom_range(RST_MIN, RST_MIN + 2)));
    t_rel1 = $time;
    // The resync is sent and waits at the verdict for the first boundary;
    // the command waits in the input register.
    wait_ref(int'($urandom_range(10, 190)));
    idle_pct = 0;
    cfg_model_deferred = kind != 0;
    cfg_send({8'(idx), 24'h0});
    cfg_model_deferred = 1'b0;
    idle_pct = 30;
    wait_ref(int'($urandom_range(1, 10)) - 1);
    pulse_rst_ref(int'($urandom_range(RST_MIN, RST_MIN + 2)));
    t_rel2 = $time;
    ready_seen_t = -1;
    ready_watch_from = t_rel2;
    // The resync of the set active before the command applies at the first
    // boundary; the command goes after it (a COMMIT then applies at the
    // next boundary, a CLEAR is taken in RUN, a SELFTEST arms).
    if (kind == 0) begin
      ref_pending_set = old_set;
      ref_pending_is_commit = 1'b0;
      ref_pending_from = 0;
    end
    nb = n_boundaries;
    wait (n_boundaries != nb);
    case (kind)
      0: begin
        ref_pending = 1'b1;
        ref_pending_set = new_set;
        ref_pending_is_commit = 1'b1;
        ref_pending_from = $time + 8 * T_REF;
      end
      1: clear_model();
      default: if (model_armed == 0) model_armed = 1;
    endcase
    wait_ref(40);
    check_resync_order(t_rel1, t_rel2, old_set, user_word, what, n_before);
    ready_watch_from = NEVER;
    n_order_checks++;
    if (n_before == 0)
      fail($sformatf(
           "%s: no resync sent between the two rst_ref releases (%0t, %0t)", what, t_rel1, t_rel2));
    else n_order_dropped++;
    if (kind == 0) begin
      // Settings and COMMIT: the set applies at a boundary and the COMMIT
      // record carries the next commit count.
      guard = 0;
      while ((commits_in_flight > 0 || commit_exp.size() > 0)
             && guard < old_set.window + new_set.window + 100) begin
        @(posedge clk_ref);
        guard++;
      end
      n_order_checks++;
      if (commit_exp.size() > 0 || commits_in_flight > 0)
        fail($sformatf("%s: COMMIT not applied or its record not received", what));
      else n_order_commits_applied++;
      wait_mid_window();
      cfg_send({8'h82, 24'h0});
      cfg_send({8'h83, 24'h0});
      cfg_send({8'h92, 24'h0});
      // Measurement: the window after the one that applied the set runs
      // with its WINDOW, so its count is WINDOW x SYS_PER_REF +-1.
      wait_windows(1);
      wait_mid_window();
      evt_latest = -1;
      cfg_send({8'h91, 24'h0});
      guard = 0;
      while (evt_latest < 0 && guard < 40) begin
        @(posedge clk_ref);
        guard++;
      end
      n_order_checks++;
      if (evt_latest < new_set.window * SPR - 1 || evt_latest > new_set.window * SPR + 1)
        fail($sformatf(
             "%s: latest count %0d after the COMMIT of WINDOW %0d, expected %0d +-1",
             what,
             evt_latest,
             new_set.window,
             new_set.window * SPR
             ));
      else n_order_window_ok++;
    end
    n_order_kind[kind]++;
    n_order_reps++;
    wait_windows(2);
    command(IDX_CLEARCMD);
    wait_ref(20);
    n_order_checks++;
    if (fault !== 1'b0)
      fail($sformatf("%s: fault set after the CLEAR that ends the repetition", what));
    else n_order_fault_cleared++;
  endtask

  // The same with a pending resync: rst_sys, a CLEAR presented at once, and
  // an rst_ref while the command bundle recovers.
  task automatic order_after_rst_sys();
    longint t_sys_rel;
    longint t_rel = -1;
    int nb;
    int n_before;
    int ref_offset = int'($urandom_range(1, 8));
    string what = "CLEAR after rst_sys and rst_ref";
    wait_windows(2);
    wait_mid_window();
    cmd_log.delete();
    pulse_rst_sys(int'($urandom_range(RST_MIN, 40)));
    t_sys_rel = $time;
    fork
      begin
        idle_pct = 0;
        cfg_model_deferred = 1'b1;
        cfg_send({IDX_CLEARCMD[7:0], 24'h0});
        cfg_model_deferred = 1'b0;
        idle_pct = 30;
      end
      begin
        wait_ref(ref_offset - 1);
        pulse_rst_ref(int'($urandom_range(RST_MIN, RST_MIN + 2)));
        t_rel = $time;
        ready_seen_t = -1;
        ready_watch_from = t_rel;
      end
    join
    nb = n_boundaries;
    wait (n_boundaries != nb);
    clear_model();
    wait_ref(40);
    check_resync_order(t_sys_rel, t_rel, PARAM_SET, cmd_word(CMD_CLEAR, PARAM_SET), what, n_before);
    $display(
        "INFO %s: rst_sys released %0t, rst_ref %0d clk_ref edges later, released %0t; resyncs sent before: %0d",
        what, t_sys_rel, ref_offset, t_rel, n_before);
    ready_watch_from = NEVER;
    if (n_before > 0) n_order_dropped++;
    n_order_kind[3]++;
    n_order_reps++;
    wait_windows(2);
    command(IDX_CLEARCMD);
    wait_ref(20);
    n_order_checks++;
    if (fault !== 1'b0)
      fail($sformatf("%s: fault set after the CLEAR that ends the repetition", what));
    else n_order_fault_cleared++;
  endtask

  task automatic scenario_resync_order();
    cmd_log_on = 1'b1;
    for (int rep = 0; rep < 4 * ORDER_REPS_PER_KIND; rep++) begin
      if (rep % 4 == 3) order_after_rst_sys();
      else order_after_rst_ref(rep % 4);
    end
    cmd_log_on = 1'b0;
    s_default_back();
  endtask

  // COMMIT acknowledged later, Pipeline and ready: a COMMIT dropped by
  // rst_ref ends when the bundle is back; its record then enters the record
  // register at the first edge with the register empty, ahead of any word's
  // record, even when a second rst_ref has taken s_ready low again by then.
  localparam int ACK_REPS = 8;
  int n_ack_reps = 0;
  int n_ack_checks = 0;
  int n_ack_setup_ok = 0;
  int n_ack_first_free = 0;
  int n_ack_order_ok = 0;
  int n_ack_free_while_busy = 0;
  int n_ack_raise[4] = '{0, 0, 0, 0};

  task automatic scenario_commit_ack();
    int raise_start = int'($urandom_range(0, 3));
    for (int rep = 0; rep < ACK_REPS; rep++) begin
      set_t s;
      int   rst1_delay = int'($urandom_range(6, 12));
      int   rst1_len = int'($urandom_range(RST_MIN, RST_MIN + 2));
      int   gap = int'($urandom_range(10, 14));
      int   rst2_len = int'($urandom_range(RST_MIN, RST_MIN + 2));
      int   raise_ref = (raise_start + rep) % 4;
      int   raise_sys = int'($urandom_range(0, SPR - 1));
      int   guard;
      in_range_set(cfg_active, s);
      wait_mid_window();
      write_shadow(s);
      wait_room(24);
      idle_pct = 0;
      sink_hold = 1'b1;
      ack_rec = rec(T_COMMIT, 0, commit_count + 1);
      ack_word = cmd_word(CMD_SETTINGS, s);
      ack_evt_commit_t = -1;
      ack_evt_read_t = -1;
      ack_entry_t = -1;
      ack_phase = 1;
      cfg_send({IDX_COMMIT[7:0], 24'h0});
      // Two READs of STATUS with m_evt_ready low: one READBACK in m_evt's
      // output register, one in the record register.
      cfg_send({8'h90, 24'h0});
      cfg_send({8'h90, 24'h0});
      fork
        // A READ waiting from before the record register frees, so that it
        // is taken at the first edge the register is free.
        cfg_send({8'h92, 24'h0});
        begin
          repeat (2) @(posedge clk_sys);
          n_ack_checks++;
          if (!(m_evt_valid && !m_evt_ready && m_evt_data[31:28] == 4'(T_READBACK)
                && u_dut.cfg_rec_valid && u_dut.cfg_rec_data[31:28] == 4'(T_READBACK)))
            fail($sformatf(
                 "COMMIT acknowledge: READBACKs not held in m_evt (%b %08h) and the record register (%b %08h)",
                 m_evt_valid,
                 m_evt_data,
                 u_dut.cfg_rec_valid,
                 u_dut.cfg_rec_data
                 ));
          else n_ack_setup_ok++;
          repeat (rst1_delay - 2) @(posedge clk_sys);
          pulse_rst_ref(rst1_len);
          // Resets: rst_ref drops the COMMIT (no boundary came); the
          // command ends once the bundle is back, and its record carries
          // the next commit count; the resync brings its set.
          commit_count++;
          commits_in_flight--;
          commit_exp.push_back('{value: ack_rec, mask: 32'hFFFF_FFFF, mandatory: 1'b1});
          wait_ref(gap - 1);
          fork
            pulse_rst_ref(rst2_len);
            begin
              @(posedge clk_ref);
              #1;
              repeat (raise_ref) @(posedge clk_ref);
              repeat (raise_sys) @(posedge clk_sys);
              sink_hold = 1'b0;
            end
          join
        end
      join
      idle_pct = 30;
      guard = 0;
      while ((ack_phase == 6 || ack_phase < 5 || ack_evt_commit_t < 0 || ack_evt_read_t < 0)
             && guard < 400) begin
        @(posedge clk_ref);
        guard++;
      end
      n_ack_checks += 2;
      if (ack_phase == 5) n_ack_first_free++;
      else if (ack_phase < 5)
        fail($sformatf(
             "COMMIT acknowledge: no free record-register edge seen (phase %0d)", ack_phase));
      if (ack_phase == 5 || ack_phase == 7) begin
        if (ack_free_while_busy) n_ack_free_while_busy++;
      end
      if (ack_evt_commit_t < 0 || ack_evt_read_t < 0)
        fail($sformatf(
             "COMMIT acknowledge: COMMIT record (%0t) or READBACK of 0x92 (%0t) not on m_evt",
             ack_evt_commit_t,
             ack_evt_read_t
             ));
      else if (ack_evt_read_t < ack_evt_commit_t)
        fail($sformatf(
             "COMMIT acknowledge: READBACK of 0x92 on m_evt at %0t before the COMMIT record at %0t",
             ack_evt_read_t,
             ack_evt_commit_t
             ));
      else n_ack_order_ok++;
      ack_phase = 0;
      n_ack_raise[raise_ref]++;
      n_ack_reps++;
      wait_windows(3);
      command(IDX_CLEARCMD);
      wait_ref(20);
      n_ack_checks++;
      if (fault !== 1'b0)
        fail("COMMIT acknowledge: fault set after the CLEAR that ends the repetition");
    end
    s_default_back();
  endtask

  // ------------------------------------------------------------------ main
  int powerup_order = 0;
  longint powerup_ref_release_t = 0;
  longint powerup_sys_release_t = 0;
  initial begin
    int rst_sys_cycles;
    int rst_ref_cycles;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    // Power-up: both resets from time 0, released in either order
    // (Resets: no order is required). Seed mod 3: 0 rst_sys ends first,
    // 1 rst_ref ends first and rst_sys up to half a window later (within one
    // window, Integration requirements), 2 both end within a few clk_ref
    // cycles of each other, either first.
    powerup_order  = seed % 3;
    rst_ref_cycles = int'($urandom_range(RST_MIN, RST_MAX));
    case (powerup_order)
      0: begin
        rst_ref_cycles = int'($urandom_range(RST_MIN + 4, RST_MAX + 20));
        rst_sys_cycles = int'($urandom_range(RST_MIN, RST_MAX));
      end
      1: rst_sys_cycles = (rst_ref_cycles + int'($urandom_range(1, P_WINDOW / 2))) * SPR;
      default: rst_sys_cycles = rst_ref_cycles * SPR + int'($urandom_range(0, 8 * SPR)) - 4 * SPR;
    endcase
    if (rst_sys_cycles < RST_MIN) rst_sys_cycles = RST_MIN;
    dist_s.push_back(0);
    dist_e.push_back(NEVER);
    open_dist = 0;
    sysrst_s.push_back(0);
    sysrst_e.push_back(NEVER);
    sysrst_half.push_back(sys_half);
    fork
      begin
        repeat (rst_ref_cycles) @(posedge clk_ref);
        #1;
        rst_ref = 1'b0;
        powerup_ref_release_t = $time;
      end
      begin
        repeat (rst_sys_cycles) @(posedge clk_sys);
        #1;
        rst_sys = 1'b0;
        powerup_sys_release_t = $time;
        sysrst_e[0] = $time;
        dist_e[0] = $time + 6 * T_REF;
      end
    join
    $display("INFO power-up: rst_ref released at %0t, rst_sys at %0t (%s first)",
             powerup_ref_release_t, powerup_sys_release_t,
             powerup_sys_release_t < powerup_ref_release_t ? "rst_sys" : "rst_ref");
    // fault is 1 from power-up until a CLEAR after a judged in-range window.
    wait_windows(3);
    if (fault !== 1'b1) fail("fault low before the first CLEAR after power-up");
    command(IDX_CLEARCMD);
    wait_ref(20);
    if (fault !== 1'b0) fail("CLEAR after the first judged window left fault set");
    case (test_name)
      "range": scenario_range();
      "fault": scenario_fault();
      "stop": scenario_stop();
      "commit": scenario_commit();
      "selftest": scenario_selftest();
      "reset": scenario_reset();
      "backpressure": scenario_backpressure();
      "config": scenario_config();
      "fifo_reset": scenario_fifo_reset();
      "periodic": scenario_periodic();
      "resync_order": scenario_resync_order();
      "commit_ack": scenario_commit_ack();
      default: fail({"unknown test ", test_name});
    endcase
    // Drain: let the last windows be classified and their records arrive.
    sink_hold = 1'b0;
    sink_ready_pct = 100;
    wait_windows(2);
    wait_ref(RT + 8);
    match_ref(1'b1);
    foreach (ref_exp[i])
    if (ref_exp[i].mandatory && ref_exp[i].t + longint'(RT + 8) * T_REF < $time)
      fail($sformatf("record never received: %s", exp_str(ref_exp[i])));
    foreach (cfg_exp[i])
    if (cfg_exp[i].mandatory) fail($sformatf("cfg record never received: %08h", cfg_exp[i].value));
    foreach (commit_exp[i])
    if (commit_exp[i].mandatory)
      fail($sformatf("COMMIT record never received: %08h", commit_exp[i].value));
    // Events: records refused while the FIFO's write side is in reset set
    // lost in the next record; no other lost with the sink always ready.
    if (n_lost_unexplained != 0)
      fail($sformatf(
           "%0d records marked lost with the sink always ready and no rst_sys before them",
           n_lost_unexplained
           ));
    if (lost_due)
      fail($sformatf(
           "records refused in the FIFO's write-side reset (from %0t), no record written after",
           lost_due_t
           ));
    report();
  end

  task automatic report();
    $display(
        "INFO test=%s seed=%0d windows=%0d judged=%0d in_band=%0d loss_windows=%0d records=%0d cfg_records=%0d",
        test_name, seed, n_boundaries, n_judged_clean, n_judged_in_band, n_loss_windows, n_records,
        n_cfg_records);
    case (test_name)
      "range": begin
        $display(
            "FIGURE judged windows, clk_sys nominal and +-4 %%: %0d a seed (run for >= 500 a seed; target >= 1000 over the seeds)",
            n_judged_in_band);
        $display("FIGURE faults and LOW/HIGH/LOSS records at nominal and +-4 %%: %0d (target 0)",
                 (fault === 1'b1 ? 1 : 0) + errors);
        if (n_judged_in_band < 500) fail("fewer than 500 judged in-range windows");
      end
      "fault": begin
        $display(
            "FIGURE fault after clk_sys leaves the limits (+6/-6 %%, 2x, 0.5x): max %.2f clk_ref cycles over %0d changes, %0d missed (target <= 2 W + H = %0d)",
            fig_fault_latency_max, fig_fault_events, fig_fault_missed, 2 * P_WINDOW + H_FAST);
        $display(
            "FIGURE CLEAR refused after a bad window / accepted after a good one: %0d / %0d of %0d (target all)",
            n_clear_refuse_expected, n_clear_accept_expected, n_clears);
      end
      "stop": begin
        $display(
            "FIGURE LOSS after the last clk_sys rising edge, stopped high and low: max %.2f clk_ref cycles over %0d stops, %0d missed (target <= W + RESP_TIMEOUT + 4 = %0d)",
            fig_loss_latency_max, fig_loss_events, fig_loss_missed, P_WINDOW + RT + 4);
        $display(
            "FIGURE stops with records delivered after clk_sys returned: %0d of %0d (target all)",
            fig_loss_after_resume, fig_loss_events);
      end
      "commit":
      $display(
          "FIGURE windows judged by a mixed set: %0d of %0d judged (target 0)",
          errors,
          n_judged_clean
      );
      "selftest":
      $display(
          "FIGURE self-tests run: %0d, failing self-test provoked: no (target: pass, fault unchanged)",
          n_selftests
      );
      "reset":
      $display(
          "FIGURE recoveries from rst_ref and rst_sys in operation, fault low after the CLEAR: %0d of %0d (target all, records as the model)",
          n_recoveries,
          RESET_EVENTS
      );
      "backpressure":
      $display(
          "FIGURE back-pressure: %0d records, %0d carried lost, %0d mandatory dropped under lost, silent losses %0d (target 0)",
          n_records,
          n_lost_marked,
          n_dropped_mandatory,
          errors
      );
      "config":
      $display(
          "FIGURE config words accepted a cycle, no record waiting: %.3f (target 1)", fig_cfg_rate
      );
      "fifo_reset":
      $display(
          "FIGURE records refused in the FIFO's write-side reset: %0d over %0d events; first records after a refusal checked, all with lost: %0d (target lost on each)",
          n_refused_certain,
          FIFO_RESET_EVENTS,
          n_lost_after_refusal
      );
      "periodic":
      $display(
          "FIGURE self-tests as the model: %0d (%0d periodic, %0d commanded); STATUS self-test counts checked: %0d",
          n_st_expected,
          n_st_periodic,
          n_selftests,
          n_st_status_checked
      );
      "resync_order": begin
        $display(
            "FIGURE resync first after a dropped resync: %0d repetitions (COMMIT %0d, CLEAR %0d, SELFTEST %0d, rst_sys then rst_ref %0d); first word after the bundle's return the resync: %0d, command sent once after the resync ended: %0d (target all)",
            n_order_reps, n_order_kind[0], n_order_kind[1], n_order_kind[2], n_order_kind[3],
            n_order_first_ok, n_order_after_ok);
        $display(
            "FIGURE resync_order: resyncs in flight at the rst_ref: %0d, repeated resyncs before the command: %0d, s_ready back to resync sent max %0d ps, COMMITs with their record: %0d and their WINDOW measured: %0d, CFG_ERROR 7 / SELFTEST records seen: %0d / %0d, fault cleared after: %0d; %0d checks",
            n_order_dropped, n_order_extra_resyncs, fig_order_return_max, n_order_commits_applied,
            n_order_window_ok, n_evt_clear_refused, n_evt_selftest, n_order_fault_cleared,
            n_order_checks);
      end
      "commit_ack":
      $display(
          "FIGURE COMMIT record at the first free record-register edge after its command ended: %0d of %0d repetitions, before the waiting READ's READBACK on m_evt: %0d (target all); register freed with s_ready low again: %0d; m_evt_ready raised 0/1/2/3 clk_ref cycles after the second rst_ref: %0d/%0d/%0d/%0d; set-ups reached %0d; %0d checks",
          n_ack_first_free,
          n_ack_reps,
          n_ack_order_ok,
          n_ack_free_while_busy,
          n_ack_raise[0],
          n_ack_raise[1],
          n_ack_raise[2],
          n_ack_raise[3],
          n_ack_setup_ok,
          n_ack_checks
      );
      default: ;
    endcase
    if (test_name == "config" && fig_cfg_rate < 1.0) fail("config words not accepted one a cycle");
    if (test_name == "resync_order" && n_order_reps != 4 * ORDER_REPS_PER_KIND)
      fail("resync_order: not every repetition ran");
    if (test_name == "commit_ack" && n_ack_reps != ACK_REPS)
      fail("commit_ack: not every repetition ran");
    if (test_name == "fifo_reset" && n_lost_after_refusal < FIFO_RESET_EVENTS)
      fail("a FIFO write-side reset event without a checked lost mark");
    if (test_name == "periodic" && (n_st_periodic < 20 || n_st_status_checked < 12))
      fail("too few periodic self-tests or STATUS counts checked");
    if (errors == 0) $display("PASS tb_fmon_top test=%s seed=%0d", test_name, seed);
    else $display("FAIL tb_fmon_top test=%s seed=%0d errors=%0d", test_name, seed, errors);
    $finish;
  endtask

endmodule
