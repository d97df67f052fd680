// Unit test of vox_fmon_verdict against doc/vox_fmon.rst, Verdict FSM: a
// cycle model of the window generator and Gray index, the wait and timeout,
// response matching and the judged and chain rules, JUDGE and SELFTEST,
// CLEAR, settings applied at a boundary (illegal sets ignored), fault and
// the in-range flag, and the records with lost marking on a full FIFO.

module tb_fmon_verdict;

  // A short window keeps many windows in a run: E = 40 x 16 = 640.
  localparam int P_WINDOW = 40;
  localparam int P_LOW = 600;
  localparam int P_HIGH = 680;
  localparam int RT = 16;
  localparam int SPR = 16;
  localparam int WINDOW_MAX = 65535;
  localparam int CLK_HALF = 20000;
  localparam int RST_MIN = 4;
  localparam int NUM_CYCLES = 200_000;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int S_INIT = 0;
  localparam int S_RUN = 1;
  localparam int S_WAIT = 2;
  localparam int S_JUDGE = 3;
  localparam int S_SELFTEST = 4;
  localparam int T_LOW = 1;
  localparam int T_HIGH = 2;
  localparam int T_LOSS = 3;
  localparam int T_CLEAR = 4;
  localparam int T_CFG_ERROR = 6;
  localparam int T_SELFTEST = 8;
  localparam int T_RESTART = 9;

  logic clk_ref = 1'b0;
  logic rst_ref = 1'b1;
  logic s_count_valid = 1'b0;
  logic [22:0] s_count_data = '0;
  logic s_cmd_valid = 1'b0;
  logic [57:0] s_cmd_data = '0;
  logic wr_full = 1'b0;
  wire s_count_ready;
  wire s_cmd_ready;
  wire [1:0] window_index;
  wire fault;
  wire in_range;
  wire settings_stale;
  wire m_wr_valid;
  wire [31:0] m_wr_data;

  vox_fmon_verdict #(
      .WINDOW      (P_WINDOW),
      .LOW_LIMIT   (P_LOW),
      .HIGH_LIMIT  (P_HIGH),
      .RESP_TIMEOUT(RT),
      .SYS_PER_REF (SPR)
  ) u_dut (
      .clk_ref       (clk_ref),
      .rst_ref       (rst_ref),
      .s_count_valid (s_count_valid),
      .s_count_ready (s_count_ready),
      .s_count_data  (s_count_data),
      .s_cmd_valid   (s_cmd_valid),
      .s_cmd_ready   (s_cmd_ready),
      .s_cmd_data    (s_cmd_data),
      .wr_full       (wr_full),
      .window_index  (window_index),
      .fault         (fault),
      .in_range      (in_range),
      .settings_stale(settings_stale),
      .m_wr_valid    (m_wr_valid),
      .m_wr_data     (m_wr_data)
  );

  always #(CLK_HALF) clk_ref = ~clk_ref;

  int errors = 0;
  int seed = 1;
  int cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t cycle=%0d %s", $time, cycles, msg);
  endtask

  always @(posedge clk_ref) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  // ------------------------------------------------------------------ model
  int st = S_INIT;
  int down = P_WINDOW - 1;
  logic [1:0] idx = 2'b00;
  int tmo = 0;
  int act_low = P_LOW, act_high = P_HIGH, act_w = P_WINDOW;
  int jl = P_LOW, jh = P_HIGH;
  bit m_fault = 1'b1, m_in_range = 1'b0, armed = 1'b0, stale = 1'b1;
  bit partial = 1'b1, awaited_partial = 1'b1, answered = 1'b0, chain = 1'b0;
  int count_r = 0, judged_count = 0;
  // The record the model makes at this edge (at most one), written into the
  // FIFO at this same edge unless wr_full drops it.
  bit made_v = 1'b0;
  logic [31:0] made;
  bit lost_flag = 1'b0;

  task automatic make_record(input logic [31:0] r);
    if (made_v) fail("two records at one edge");
    made_v = 1'b1;
    made   = r;
  endtask
  bit model_valid = 1'b0;  // the model starts at the first edge that samples rst_ref
  int n_windows = 0, n_judged = 0, n_loss = 0, n_low = 0, n_high = 0, n_selftest = 0;
  int n_clear_ok = 0, n_clear_refused = 0, n_commits = 0, n_illegal_sets = 0, n_dropped = 0;

  function automatic logic [1:0] gray_next(input logic [1:0] g);
    return {g[0], ~g[1]};
  endfunction

  function automatic logic [31:0] rec(input int typ, input int tag, input int value);
    return {4'(typ), 1'b0, 7'(tag), 20'(value)};
  endfunction

  function automatic bit legal_set(input logic [57:0] c);
    int lo = int'(c[19:0]);
    int hi = int'(c[39:20]);
    int w = int'(c[55:40]);
    return lo >= 1 && lo < hi && hi <= (1 << 20) - 2 && w >= RT + 8 && w <= WINDOW_MAX;
  endfunction

  always @(posedge clk_ref) begin
    // Inputs of the cycle before this edge.
    bit cmd_hs;
    bit count_hs;
    int next_st;
    cmd_hs   = s_cmd_valid && s_cmd_ready;
    count_hs = s_count_valid && s_count_ready;
    made_v   = 1'b0;
    if (rst_ref) begin
      model_valid = 1'b1;
      st = S_INIT;
      down = P_WINDOW - 1;
      idx = 2'b00;
      act_low = P_LOW;
      act_high = P_HIGH;
      act_w = P_WINDOW;
      jl = P_LOW;
      jh = P_HIGH;
      m_fault = 1'b1;
      m_in_range = 1'b0;
      armed = 1'b0;
      stale = 1'b1;
      partial = 1'b1;
      answered = 1'b0;
      chain = 1'b0;
      lost_flag = 1'b0;
      // A command taken in rst_ref is discarded.
    end else if (model_valid) begin
      bit boundary;
      boundary = (down == 0);
      if (s_count_valid && !s_count_ready)
        fail("s_count_ready low: the verdict must acknowledge every word");
      next_st = st;
      if (boundary && st != S_RUN) fail($sformatf("boundary in state %0d", st));
      case (st)
        S_INIT: begin
          next_st = S_RUN;
          make_record(rec(T_RESTART, 0, 0));
        end
        S_RUN: begin
          if (boundary) begin
            next_st = S_WAIT;
            n_windows++;
            tmo = RT - 1;
            jl = act_low;
            jh = act_high;
            chain = answered;
            answered = 1'b0;
            awaited_partial = partial;
            partial = 1'b0;
          end
          if (cmd_hs) begin
            case (s_cmd_data[57:56])
              2'd0: begin
                if (!boundary) fail("settings command taken away from a boundary edge");
                if (legal_set(s_cmd_data)) begin
                  act_low = int'(s_cmd_data[19:0]);
                  act_high = int'(s_cmd_data[39:20]);
                  act_w = int'(s_cmd_data[55:40]);
                  stale = 1'b0;
                  n_commits++;
                end else n_illegal_sets++;
              end
              2'd1: begin
                if (m_in_range) begin
                  m_fault = 1'b0;
                  make_record(rec(T_CLEAR, 0, judged_count));
                  n_clear_ok++;
                end else begin
                  make_record(rec(T_CFG_ERROR, 7'h42, 7));
                  n_clear_refused++;
                end
              end
              2'd2: begin
                armed = 1'b1;
              end
              default: fail("command code 3 taken");
            endcase
          end
        end
        S_WAIT: begin
          if (cmd_hs) fail("command taken outside RUN");
          if (count_hs && s_count_data[21:20] == idx) begin
            answered = 1'b1;
            if (s_count_data[22] && !awaited_partial && chain) begin
              count_r = int'(s_count_data[19:0]);
              next_st = S_JUDGE;
              n_judged++;
            end else next_st = S_RUN;
          end else if (tmo == 0) begin
            next_st = S_RUN;
            m_fault = 1'b1;
            m_in_range = 1'b0;
            make_record(rec(T_LOSS, 0, RT));
            n_loss++;
          end else tmo--;
        end
        S_JUDGE: begin
          bit below;
          bit above;
          below = count_r < jl;
          above = count_r > jh;
          if (cmd_hs) fail("command taken outside RUN");
          if (below) begin
            make_record(rec(T_LOW, 0, count_r));
            n_low++;
          end else if (above) begin
            make_record(rec(T_HIGH, 0, count_r));
            n_high++;
          end
          if (below || above) m_fault = 1'b1;
          m_in_range = !(below || above);
          judged_count = count_r;
          next_st = armed ? S_SELFTEST : S_RUN;
        end
        S_SELFTEST: begin
          bit b2;
          bit a2;
          bit failed;
          b2 = count_r < jh;
          a2 = count_r > jl;
          failed = !(b2 || a2);
          if (cmd_hs) fail("command taken outside RUN");
          make_record(rec(T_SELFTEST, {4'b0, a2, b2, failed}, count_r));
          if (failed) begin
            m_fault = 1'b1;
            m_in_range = 1'b0;
          end
          armed = 1'b0;
          n_selftest++;
          next_st = S_RUN;
        end
        default: ;
      endcase
      if (boundary) begin
        idx  = gray_next(idx);
        down = act_w - 1;
      end else down--;
      st = next_st;
      // The FIFO write of this edge.
      if (made_v && !wr_full) begin
        if (m_wr_valid !== 1'b1 || m_wr_data !== (made | (32'(lost_flag) << 27)))
          fail($sformatf(
               "FIFO write %b %08h, model %08h lost %b", m_wr_valid, m_wr_data, made, lost_flag));
        lost_flag = 1'b0;
      end else begin
        if (m_wr_valid !== 1'b0)
          fail($sformatf("FIFO write %08h, model %s", m_wr_data, made_v ? "drops on full" : "none"
               ));
        if (made_v) begin
          lost_flag = 1'b1;
          n_dropped++;
        end
      end
    end
  end

  bit trace = 1'b0;
  always @(posedge clk_ref)
    if (trace)
      $display(
          "TRACE c=%0d st=%0d down=%0d idx=%b cv=%b cd=%06h cmdv=%b cmdr=%b cmd=%h full=%b wr=%b %08h",
          cycles,
          st,
          down,
          idx,
          s_count_valid,
          s_count_data,
          s_cmd_valid,
          s_cmd_ready,
          s_cmd_data,
          wr_full,
          m_wr_valid,
          m_wr_data
      );

  // Outputs after each edge, against the model.
  always @(negedge clk_ref) begin
    if (model_valid) begin
      if (window_index !== idx) fail($sformatf("window_index %b, model %b", window_index, idx));
      if (fault !== m_fault) fail($sformatf("fault %b, model %b", fault, m_fault));
      if (in_range !== m_in_range) fail($sformatf("in_range %b, model %b", in_range, m_in_range));
      if (settings_stale !== stale)
        fail($sformatf("settings_stale %b, model %b", settings_stale, stale));
    end
  end

  // ------------------------------------------------------------------ stimulus
  // The clk_sys side: after each index step a count word after a random
  // delay (some after the timeout, some with a stale index or incomplete).
  int count_mode = 0;  // 0 in range, 1 random around the limits, 2 far out
  int late_pct = 5;

  task automatic count_driver();
    logic [1:0] last_idx = 2'b00;
    forever begin
      @(negedge clk_ref);
      if (window_index !== last_idx && !rst_ref) begin
        int delay = ($urandom_range(
            1, 100
        ) <= late_pct) ? int'($urandom_range(
            RT, RT + 6
        )) : int'($urandom_range(
            0, 6
        ));
        int value;
        logic [1:0] word_idx = window_index;
        bit complete = ($urandom_range(0, 19) != 0);
        last_idx = window_index;
        case (count_mode)
          0: value = int'($urandom_range(act_low, act_high));
          1: value = int'($urandom_range(act_low - 3, act_high + 3));
          default:
          value = $urandom_range(0, 1) ? int'($urandom_range(0, act_low - 1)) :
              int'($urandom_range(act_high + 1, (1 << 20) - 1));
        endcase
        if ($urandom_range(0, 29) == 0) word_idx = gray_next(word_idx);
        repeat (delay) @(negedge clk_ref);
        if ($urandom_range(0, 29) != 0) begin
          s_count_valid = 1'b1;
          s_count_data  = {complete, word_idx, 20'(value)};
          @(negedge clk_ref);
          s_count_valid = 1'b0;
        end
      end else last_idx = window_index;
    end
  endtask

  task automatic send_cmd(input logic [57:0] c);
    @(negedge clk_ref);
    s_cmd_valid = 1'b1;
    s_cmd_data  = c;
    do @(negedge clk_ref); while (!(s_cmd_hs_seen));
    s_cmd_valid = 1'b0;
  endtask
  bit s_cmd_hs_seen = 1'b0;
  // The FIFO's full flag changes only just after an edge.
  int full_pct = 8;
  always @(posedge clk_ref) begin
    #1;
    wr_full <= ($urandom_range(0, 99) < full_pct);
  end
  always @(posedge clk_ref) s_cmd_hs_seen = s_cmd_valid && s_cmd_ready;

  task automatic random_set(output logic [57:0] c);
    int w = int'($urandom_range(RT + 8, 80));
    int e = w * SPR;
    int lo = e - int'($urandom_range(1, e / 10));
    int hi = e + int'($urandom_range(1, e / 10));
    c = {2'd0, 16'(w), 20'(hi), 20'(lo)};
    // Some illegal sets: crossed limits, WINDOW below the minimum, LOW 0.
    case ($urandom_range(
        0, 9
    ))
      0: c[39:20] = c[19:0];
      1: c[55:40] = 16'(RT + 7);
      2: c[19:0] = 20'd0;
      default: ;
    endcase
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    repeat (RST_MIN + 2) @(posedge clk_ref);
    #1;
    rst_ref = 1'b0;
    fork
      count_driver();
    join_none
    while (cycles < NUM_CYCLES) begin
      int pick;
      pick = int'($urandom_range(0, 99));
      if (cycles % 5000 == 0) begin
        count_mode = int'($urandom_range(0, 2));
        late_pct   = int'($urandom_range(0, 10));
      end
      if (pick < 10) begin
        logic [57:0] c;
        random_set(c);
        send_cmd(c);
      end else if (pick < 25) send_cmd({2'd1, 56'($urandom)});
      else if (pick < 32) send_cmd({2'd2, 56'($urandom)});
      else if (pick < 33) begin
        @(posedge clk_ref);
        #1;
        rst_ref = 1'b1;
        repeat ($urandom_range(RST_MIN, 10)) @(posedge clk_ref);
        #1;
        rst_ref = 1'b0;
      end else repeat ($urandom_range(1, 60)) @(negedge clk_ref);
    end
    full_pct = 0;
    repeat (100) @(posedge clk_ref);
    $display(
        "INFO windows=%0d judged=%0d low=%0d high=%0d loss=%0d selftest=%0d clear_ok=%0d clear_refused=%0d commits=%0d illegal_sets=%0d dropped=%0d",
        n_windows, n_judged, n_low, n_high, n_loss, n_selftest, n_clear_ok, n_clear_refused,
        n_commits, n_illegal_sets, n_dropped);
    $display(
        "FIGURE verdict outputs and records against the cycle model over %0d windows: %0d mismatches (target 0)",
        n_windows, errors);
    if (n_selftest == 0 || n_loss == 0 || n_low + n_high == 0 || n_clear_ok == 0 || n_clear_refused == 0
        || n_illegal_sets == 0 || n_dropped == 0)
      fail("a verdict case was not exercised");
    if (errors == 0) $display("PASS tb_fmon_verdict seed=%0d", seed);
    else $display("FAIL tb_fmon_verdict seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
