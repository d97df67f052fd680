// Unit test of vox_fmon_cfg_ctrl against doc/vox_fmon.rst, Configuration:
// a model of the shadow and active sets, poison, the error codes in their
// order, READBACK values, the command words sent on m_cmd (COMMIT, CLEAR,
// SELFTEST, resyncs), the COMMIT record after the command is acknowledged,
// SELFTEST_PERIOD (reset value the parameter, its rejects, carried in every
// command word), the STATUS self-test count, rst_sys in operation, a dropped
// resync resent before a waiting user command, a COMMIT acknowledge held
// while the bundle's s_ready falls again, and the one-word-a-cycle figure.

module tb_fmon_cfg_ctrl;

  localparam int P_WINDOW = 250;
  localparam int P_LOW = 3800;
  localparam int P_HIGH = 4200;
  localparam int RT = 16;
  localparam int SPR = 16;
  // A nonzero reset value, so that the parameter reaches the reset set.
  localparam int P_PERIOD = 7;
  localparam int WINDOW_MAX = 65535;
  localparam int CLK_HALF = 1250;
  localparam int RST_MIN = 4;
  localparam int NUM_WORDS = 6000;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int T_COMMIT = 5;
  localparam int T_CFG_ERROR = 6;
  localparam int T_READBACK = 7;
  // The command bundle's return to zero after a send, in clk_sys cycles.
  localparam int BUNDLE_BUSY_MIN = 6;
  localparam int BUNDLE_BUSY_MAX = 60;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  logic m_cmd_ready = 1'b0;
  logic fault = 1'b1;
  logic in_range = 1'b0;
  logic settings_stale = 1'b0;
  logic [19:0] latest_count = 20'd4000;
  logic latest_complete = 1'b1;
  logic m_rec_ready = 1'b1;
  wire s_cfg_ready;
  wire m_cmd_valid;
  wire [73:0] m_cmd_data;
  // The reference domain's self-test count, Gray coded.
  logic [7:0] selftest_gray = 8'h00;
  wire fault_sys;
  wire m_rec_valid;
  wire [31:0] m_rec_data;

  vox_fmon_cfg_ctrl #(
      .WINDOW         (P_WINDOW),
      .LOW_LIMIT      (P_LOW),
      .HIGH_LIMIT     (P_HIGH),
      .RESP_TIMEOUT   (RT),
      .SYS_PER_REF    (SPR),
      .SELFTEST_PERIOD(P_PERIOD)
  ) u_dut (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .s_cfg_valid    (s_cfg_valid),
      .s_cfg_ready    (s_cfg_ready),
      .s_cfg_data     (s_cfg_data),
      .m_cmd_valid    (m_cmd_valid),
      .m_cmd_ready    (m_cmd_ready),
      .m_cmd_data     (m_cmd_data),
      .fault          (fault),
      .in_range       (in_range),
      .settings_stale (settings_stale),
      .selftest_count (selftest_gray),
      .latest_count   (latest_count),
      .latest_complete(latest_complete),
      .fault_sys      (fault_sys),
      .m_rec_valid    (m_rec_valid),
      .m_rec_ready    (m_rec_ready),
      .m_rec_data     (m_rec_data)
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

  // ------------------------------------------------------------------ model
  typedef struct {
    int low;
    int high;
    int window;
    int period;
  } set_t;
  localparam set_t PARAM_SET = '{low: P_LOW, high: P_HIGH, window: P_WINDOW, period: P_PERIOD};
  set_t active = PARAM_SET;
  set_t shadow = PARAM_SET;
  bit poisoned = 1'b0;
  int commit_count = 0;
  // Expected records (READBACK and CFG_ERROR in word order), with a mask;
  // expected command words in order (resyncs, COMMITs, CLEARs, SELFTESTs).
  logic [31:0] rec_exp[$];
  logic [31:0] rec_mask[$];
  logic [73:0] cmd_exp[$];
  bit cmd_is_commit[$];
  int commits_waiting = 0;  // COMMIT records due after acknowledged commands
  int busy = 0;
  bit busy_hold = 1'b0;  // the next command keeps the bundle busy for BUNDLE_BUSY_MAX
  bit busy_commit = 1'b0;
  bit resync_expected = 1'b1;  // after rst_sys: a resync of the parameter set
  set_t resync_set = PARAM_SET;  // the set the expected resync carries
  bit drop_resync = 1'b0;  // the next resync is dropped by a rst_ref
  bit resync_redo = 1'b0;  // a resync was dropped: the next word must be the resync
  int n_records = 0, n_cmds = 0, n_errors_by_code[8];
  int n_period_rejects = 0, n_status_counts = 0, n_period_commits = 0;

  function automatic logic [31:0] rec(input int typ, input int tag, input int value);
    return {4'(typ), 1'b0, 7'(tag), 20'(value)};
  endfunction

  // Command bundle word: LOW, HIGH, WINDOW, command, SELFTEST_PERIOD.
  function automatic logic [73:0] cmd_word(input int code, input set_t s);
    return {16'(s.period), 2'(code), 16'(s.window), 20'(s.high), 20'(s.low)};
  endfunction

  // The set a settings word carries.
  function automatic set_t set_of(input logic [73:0] word);
    set_t word_set;
    word_set.low = int'(word[19:0]);
    word_set.high = int'(word[39:20]);
    word_set.window = int'(word[55:40]);
    word_set.period = int'(word[73:58]);
    return word_set;
  endfunction

  function automatic logic [7:0] gray_to_bin(input logic [7:0] g);
    logic [7:0] b;
    b[7] = g[7];
    for (int i = 6; i >= 0; i--) b[i] = b[i+1] ^ g[i];
    return b;
  endfunction

  task automatic expect_rec(input logic [31:0] v, input logic [31:0] m);
    rec_exp.push_back(v);
    rec_mask.push_back(m);
  endtask

  task automatic cfg_error(input logic [7:0] idx, input int code);
    expect_rec(rec(T_CFG_ERROR, int'(idx[6:0]), code), 32'hFFFF_FFFF);
    n_errors_by_code[code]++;
    if (code <= 3) poisoned = 1'b1;
  endtask

  function automatic int field(input set_t s, input int f);
    case (f)
      0: return s.low;
      1: return s.high;
      2: return s.window;
      default: return s.period;
    endcase
  endfunction

  task automatic model_word(input logic [31:0] word);
    logic [ 7:0] idx;
    logic [23:0] val;
    idx = word[31:24];
    val = word[23:0];
    if (idx[7]) begin
      int f;
      bit sh;
      f  = int'(idx[5:0]);
      sh = idx[6];
      if (!(f <= 3 || (f >= 'h10 && f <= 'h12 && !sh))) cfg_error(idx, 1);
      else if (val != 0) cfg_error(idx, 2);
      else if (f <= 3)
        expect_rec(rec(T_READBACK, int'(idx[6:0]), field(sh ? shadow : active, f)), 32'hFFFF_FFFF);
      else if (f == 'h10) begin
        // STATUS: fault_sys, in-range, poisoned and complete from the
        // steady inputs; busy and stale not checked here.
        logic [19:0] v;
        v = '0;
        v[0] = fault;
        v[1] = in_range;
        v[2] = poisoned;
        v[4] = latest_complete;
        v[13:6] = gray_to_bin(selftest_gray);
        n_status_counts++;
        expect_rec(rec(T_READBACK, int'(idx[6:0]), int'(v)), 32'hFFFF_FFF7 & ~32'h20);
      end else if (f == 'h11)
        expect_rec(rec(T_READBACK, int'(idx[6:0]), int'(latest_count)), 32'hFFFF_FFFF);
      // The count read is the one when the READ is applied: with a COMMIT
      // in flight it may already include it, so its value is not checked.
      else if (busy_commit || cmd_is_commit.size() != 0 || commits_waiting != 0)
        expect_rec(rec(T_READBACK, int'(idx[6:0]), 0), 32'hFFF0_0000);
      else expect_rec(rec(T_READBACK, int'(idx[6:0]), commit_count), 32'hFFFF_FFFF);
    end else begin
      case (idx)
        8'h00:
        if (val[23:20] != 0) cfg_error(idx, 2);
        else if (val == 0) cfg_error(idx, 3);
        else shadow.low = int'(val);
        8'h01:
        if (val[23:20] != 0 || val == 24'h0F_FFFF) cfg_error(idx, 2);
        else shadow.high = int'(val);
        8'h02:
        if (val[23:16] != 0 || int'(val) > WINDOW_MAX) cfg_error(idx, 2);
        else if (int'(val) < RT + 8) cfg_error(idx, 3);
        else shadow.window = int'(val);
        8'h03:
        if (val[23:16] != 0) begin
          cfg_error(idx, 2);
          n_period_rejects++;
        end else shadow.period = int'(val);
        8'h40:
        if (val != 0) cfg_error(idx, 2);
        else if (poisoned) begin
          cfg_error(idx, 5);
          shadow   = active;
          poisoned = 1'b0;
        end else if (shadow.low >= shadow.high) cfg_error(idx, 6);
        else begin
          active = shadow;
          cmd_exp.push_back(cmd_word(0, shadow));
          cmd_is_commit.push_back(1'b1);
        end
        8'h41:
        if (val != 0) cfg_error(idx, 2);
        else begin
          shadow   = active;
          poisoned = 1'b0;
        end
        8'h42:
        if (val != 0) cfg_error(idx, 2);
        else begin
          cmd_exp.push_back(cmd_word(1, active));
          cmd_is_commit.push_back(1'b0);
        end
        8'h43:
        if (val != 0) cfg_error(idx, 2);
        else begin
          cmd_exp.push_back(cmd_word(2, active));
          cmd_is_commit.push_back(1'b0);
        end
        default: cfg_error(idx, 1);
      endcase
    end
  endtask

  // ------------------------------------------------------------------ command bundle stand-in
  // Takes a word when idle, then stays busy for its return to zero; a
  // COMMIT's acknowledge completes at the end of that time.
  always @(posedge clk_sys) begin
    if (rst_sys) begin
      // A command in flight completes; the model's queue empties.
      cmd_exp.delete();
      cmd_is_commit.delete();
      rec_exp.delete();
      rec_mask.delete();
      active = PARAM_SET;
      shadow = PARAM_SET;
      poisoned = 1'b0;
      commit_count = 0;
      commits_waiting = 0;
      resync_expected = 1'b1;
      resync_set = PARAM_SET;
      resync_redo = 1'b0;
    end else begin
      if (m_cmd_valid && m_cmd_ready) begin
        logic [73:0] resync_word;
        bit resync_late;
        n_cmds++;
        resync_word = cmd_word(0, resync_set);
        // After a dropped resync the next word must be the resync again. A
        // user command sent instead is reported once and then taken as the
        // command it is; the resync is still expected.
        resync_late = resync_expected && resync_redo && m_cmd_data !== resync_word;
        if (resync_late) begin
          fail($sformatf(
               "first word after a dropped resync %h, not the resync %h", m_cmd_data, resync_word));
          resync_redo = 1'b0;
        end
        if (resync_expected && !resync_late) begin
          if (m_cmd_data !== resync_word)
            fail($sformatf("resync %h, model %h", m_cmd_data, resync_word));
          busy_commit = 1'b0;
          if (drop_resync) begin
            // A rst_ref drops it before the boundary: the settings stay
            // stale, so the resync is due again when the bundle returns.
            drop_resync = 1'b0;
            resync_redo = 1'b1;
            n_resync_drops++;
          end else begin
            resync_expected = 1'b0;
            resync_redo = 1'b0;
            n_resyncs++;
            // The reference domain clears its stale flag at the boundary that
            // applies the resync, before the acknowledge returns.
            settings_stale <= 1'b0;
          end
        end else if (cmd_exp.size() == 0) fail($sformatf("command %h sent, none due", m_cmd_data));
        else begin
          logic [73:0] e;
          e = cmd_exp.pop_front();
          busy_commit = cmd_is_commit.pop_front();
          if (m_cmd_data !== e) fail($sformatf("command %h, model %h", m_cmd_data, e));
          // A resync still to come carries the set this COMMIT made active.
          if (busy_commit) resync_set = set_of(e);
        end
        busy = busy_hold ? BUNDLE_BUSY_MAX : int'($urandom_range(BUNDLE_BUSY_MIN, BUNDLE_BUSY_MAX));
        busy_hold = 1'b0;
      end else if (busy > 0) begin
        busy--;
        if (busy == 0 && busy_commit) begin
          commit_count++;
          commits_waiting++;
          busy_commit = 1'b0;
        end
      end
      if (m_rec_valid && m_rec_ready) begin
        n_records++;
        if (m_rec_data[31:28] == 4'(T_COMMIT)) begin
          if (commits_waiting == 0)
            fail($sformatf("COMMIT record %08h before its acknowledge", m_rec_data));
          else begin
            commits_waiting--;
            if (m_rec_data[19:0] !== 20'(commit_count - commits_waiting) || m_rec_data[27:20] !== 0)
              fail($sformatf(
                   "COMMIT record %08h, model count %0d", m_rec_data, commit_count - commits_waiting
                   ));
          end
        end else if (rec_exp.size() == 0) fail($sformatf("record %08h, none due", m_rec_data));
        else begin
          logic [31:0] e;
          logic [31:0] m;
          e = rec_exp.pop_front();
          m = rec_mask.pop_front();
          if (((m_rec_data ^ e) & m) != 0)
            fail($sformatf("record %08h, model %08h mask %08h", m_rec_data, e, m));
        end
      end
    end
    #1;
    m_cmd_ready <= !rst_sys && busy <= 1;
    m_rec_ready <= ($urandom_range(1, 100) <= rec_ready_pct);
  end
  int rec_ready_pct = 100;
  int n_resyncs = 0;
  int n_resync_drops = 0;

  // After rst_ref alone the reference domain raises settings stale:
  // cfg_ctrl resends its active set, with no record, before user commands.
  task automatic stale_resync();
    while (cmd_exp.size() != 0 || busy != 0 || resync_expected) @(posedge clk_sys);
    #1;
    resync_expected = 1'b1;
    resync_set = active;
    settings_stale = 1'b1;
    while (resync_expected) @(posedge clk_sys);
  endtask

  // Pipeline and ready: a due resync goes before any user command. A CLEAR
  // holds the bundle while a SELFTEST waits in the input register; settings
  // stale then rises, and the next command sent must be the resync (the
  // bundle stand-in checks it), the SELFTEST after it.
  int n_resync_first = 0;
  task automatic stale_while_queued();
    int saved_idle_pct;
    while (cmd_exp.size() != 0 || busy != 0 || resync_expected) @(posedge clk_sys);
    saved_idle_pct = idle_pct;
    idle_pct = 0;
    busy_hold = 1'b1;
    send({8'h42, 24'h0});
    while (cmd_exp.size() != 0) @(posedge clk_sys);
    send({8'h43, 24'h0});
    // The stale level needs its synchronizer's edges before the bundle frees.
    if (busy < BUNDLE_BUSY_MAX / 2) fail("directed resync case: the bundle freed too early");
    #1;
    resync_expected = 1'b1;
    resync_set = active;
    settings_stale = 1'b1;
    while (resync_expected) @(posedge clk_sys);
    if (cmd_exp.size() != 1) fail("directed resync case: the SELFTEST went before the resync");
    else n_resync_first++;
    idle_pct = saved_idle_pct;
  endtask

  // Waits until no command, resync or record is outstanding.
  task automatic wait_quiet();
    while (cmd_exp.size() != 0 || busy != 0 || resync_expected || rec_exp.size() != 0 ||
           commits_waiting != 0 || m_rec_valid)
      @(posedge clk_sys);
  endtask

  function automatic logic [31:0] user_command(input int kind);
    case (kind)
      0: return {8'h40, 24'h0};
      1: return {8'h42, 24'h0};
      default: return {8'h43, 24'h0};
    endcase
  endfunction

  // Bundle handshake: the first cycle with the bundle's s_ready high after a
  // send ends that command. A resync dropped by rst_ref leaves the settings
  // stale, so from that cycle the resync is due again and goes before the
  // COMMIT (kind 0), CLEAR (1) or SELFTEST (2) that waited meanwhile in the
  // input register: the stand-in checks that the next word sent is the
  // resync. With after_rst_sys the dropped resync is the one pending after
  // rst_sys (the rst_ref comes while the bundle recovers).
  int n_drop_resync_first = 0;
  task automatic resync_drop_case(input int kind, input bit after_rst_sys);
    int saved_idle_pct;
    int saved_rec_pct;
    int errors_before;
    saved_idle_pct = idle_pct;
    saved_rec_pct = rec_ready_pct;
    idle_pct = 0;
    rec_ready_pct = 100;
    wait_quiet();
    errors_before = errors;
    if (after_rst_sys) begin
      @(posedge clk_sys);
      #1;
      rst_sys = 1'b1;
      // The rst_ref comes while the bundle recovers: the settings go stale.
      settings_stale = 1'b1;
      drop_resync = 1'b1;
      busy_hold = 1'b1;
      repeat (RST_MIN) @(posedge clk_sys);
      #1;
      rst_sys = 1'b0;
    end
    // A COMMIT of a set that differs from the active one, so that it cannot
    // pass for the resync.
    if (kind == 0) begin
      send({8'h41, 24'h0});
      send({8'h02, 8'h0, 16'(active.window == 100 ? 101 : 100)});
    end
    if (!after_rst_sys) begin
      #1;
      resync_set = active;
      drop_resync = 1'b1;
      busy_hold = 1'b1;
      resync_expected = 1'b1;
      settings_stale = 1'b1;
    end
    while (drop_resync) @(posedge clk_sys);
    send(user_command(kind));
    if (busy < 4) fail("directed drop case: the bundle returned before the user command waited");
    while (resync_expected) @(posedge clk_sys);
    if (cmd_exp.size() != 1) fail("directed drop case: the user command went before the resync");
    else if (errors == errors_before) n_drop_resync_first++;
    idle_pct = saved_idle_pct;
    rec_ready_pct = saved_rec_pct;
  endtask

  // COMMIT acknowledged later: an ended COMMIT's acknowledge holds until the
  // record register takes it, whatever the bundle's s_ready does after. A
  // READBACK holds the record register while the COMMIT ends; then the
  // bundle's s_ready falls again (a rst_ref while idle: the bundle recovers
  // and the settings go stale). When the READBACK is taken at edge e the
  // register is free in the cycle after, so the COMMIT record enters at edge
  // e + 1 and is on m_rec at edge e + 2, with s_ready still low.
  int n_ack_held = 0;
  task automatic ack_hold_case();
    int saved_idle_pct;
    int saved_rec_pct;
    saved_idle_pct = idle_pct;
    saved_rec_pct = rec_ready_pct;
    idle_pct = 0;
    rec_ready_pct = 100;
    wait_quiet();
    send({8'h41, 24'h0});
    rec_ready_pct = 0;
    busy_hold = 1'b1;
    send({8'h40, 24'h0});
    send({8'h80, 24'h0});
    // The stand-in counts the acknowledge one edge after s_ready returns.
    while (commits_waiting == 0) @(posedge clk_sys);
    repeat (4) @(posedge clk_sys);
    if (!m_rec_valid || m_rec_data[31:28] != 4'(T_READBACK))
      fail("directed acknowledge case: the READBACK does not hold the record register");
    #1;
    busy = BUNDLE_BUSY_MAX;
    resync_expected = 1'b1;
    resync_set = active;
    settings_stale = 1'b1;
    repeat (4) @(posedge clk_sys);
    rec_ready_pct = 100;
    do @(posedge clk_sys); while (!(m_rec_valid && m_rec_ready));
    @(posedge clk_sys);
    @(posedge clk_sys);
    if (m_cmd_ready) fail("directed acknowledge case: the bundle returned before the check");
    else if (!m_rec_valid || m_rec_data[31:28] != 4'(T_COMMIT))
      fail($sformatf(
           "directed acknowledge case: record register free, no COMMIT record next (%0b %08h)",
           m_rec_valid,
           m_rec_data
           ));
    else n_ack_held++;
    while (resync_expected) @(posedge clk_sys);
    idle_pct = saved_idle_pct;
    rec_ready_pct = saved_rec_pct;
  endtask

  // ------------------------------------------------------------------ stimulus
  int idle_pct = 20;
  task automatic send(input logic [31:0] w);
    @(posedge clk_sys);
    while ($urandom_range(1, 100) <= idle_pct) @(posedge clk_sys);
    #1;
    s_cfg_valid = 1'b1;
    s_cfg_data  = w;
    do @(posedge clk_sys); while (!(s_cfg_ready && !rst_sys));
    model_word(w);
    #1;
    s_cfg_valid = 1'b0;
  endtask

  function automatic logic [31:0] random_word();
    case ($urandom_range(
        0, 12
    ))
      0: return {8'h00, 4'h0, 20'($urandom_range(0, 5000))};
      1: return {8'h01, 4'h0, 20'($urandom_range(3000, 5000))};
      2: return {8'h02, 8'h0, 16'($urandom_range(20, 400))};
      3: return {8'h40, 24'h0};
      4: return {8'h41, 24'h0};
      5: return {8'h42, 24'h0};
      6: return {8'h43, 24'h0};
      7: return {8'h80 | 8'($urandom_range(0, 3)) | ($urandom_range(0, 1) ? 8'h40 : 8'h00), 24'h0};
      8: return {8'h80 | 8'($urandom_range('h10, 'h12)), 24'h0};
      9: return {8'($urandom), 24'($urandom)};
      10: return {8'($urandom_range(0, 3)), 24'($urandom) | 24'h10_0000};
      11: return {8'h03, 7'h0, 1'($urandom_range(0, 3) == 0), 16'($urandom)};
      default: return {8'h01, 4'h0, 20'h0_FFFF} | 32'(($urandom_range(0, 1)) << 20) * 32'h0000_0000;
    endcase
  endfunction

  task automatic pulse_reset(input int n);
    @(posedge clk_sys);
    #1;
    rst_sys = 1'b1;
    repeat (n) @(posedge clk_sys);
    #1;
    rst_sys = 1'b0;
  endtask

  real fig_rate = 0.0;
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (RST_MIN + 2) @(posedge clk_sys);
    #1;
    rst_sys = 1'b0;
    repeat (200) @(posedge clk_sys);
    for (int i = 0; i < NUM_WORDS; i++) begin
      if (i % 500 == 0) begin
        // The READs before the change are applied first: a READ samples
        // STATUS and the latest count when it is applied.
        while (rec_exp.size() != 0) @(posedge clk_sys);
        rec_ready_pct = int'($urandom_range(20, 100));
        idle_pct = int'($urandom_range(0, 60));
        fault = $urandom_range(0, 1);
        in_range = $urandom_range(0, 1);
        latest_count = 20'($urandom);
        latest_complete = $urandom_range(0, 1);
        // Any Gray value: its synchronizers settle in the wait below.
        selftest_gray = 8'($urandom);
        repeat (10) @(posedge clk_sys);
      end
      send(random_word());
      if (i % 500 == 100) resync_drop_case((i / 500) % 3, 1'b0);
      if (i % 500 == 300) ack_hold_case();
      if (i % 1500 == 1200) resync_drop_case((i / 1500) % 3, 1'b1);
      if (i % 500 == 250) stale_resync();
      if (i % 500 == 400) stale_while_queued();
      if (i % 1500 == 700) begin
        repeat (100) @(posedge clk_sys);
        pulse_reset(int'($urandom_range(RST_MIN, 12)));
        repeat (200) @(posedge clk_sys);
      end
    end
    // Throughput: writes back to back, no record waiting.
    begin
      int accepted = 0;
      rec_ready_pct = 100;
      repeat (200) @(posedge clk_sys);
      #1;
      s_cfg_valid = 1'b1;
      s_cfg_data  = {8'h02, 8'h0, 16'(P_WINDOW)};
      for (int c = 0; c < 1000; c++) begin
        @(posedge clk_sys);
        if (s_cfg_ready) accepted++;
      end
      #1;
      s_cfg_valid = 1'b0;
      shadow.window = P_WINDOW;
      fig_rate = real'(accepted) / 1000.0;
    end
    repeat (200) @(posedge clk_sys);
    if (rec_exp.size() != 0) fail($sformatf("%0d records never made", rec_exp.size()));
    if (cmd_exp.size() != 0) fail($sformatf("%0d commands never sent", cmd_exp.size()));
    if (commits_waiting != 0) fail($sformatf("%0d COMMIT records never made", commits_waiting));
    if (n_resyncs < NUM_WORDS / 500) fail("stale resyncs not all seen");
    if (n_resync_first != NUM_WORDS / 500) fail("resyncs ahead of a waiting command not all seen");
    if (n_resync_drops != NUM_WORDS / 500 + NUM_WORDS / 1500)
      fail($sformatf("dropped resyncs: %0d", n_resync_drops));
    if (n_drop_resync_first != NUM_WORDS / 500 + NUM_WORDS / 1500)
      fail($sformatf("resyncs resent first after a drop: %0d", n_drop_resync_first));
    if (n_ack_held != NUM_WORDS / 500)
      fail($sformatf("COMMIT acknowledges held across s_ready: %0d", n_ack_held));
    $display("INFO dropped resyncs resent first: %0d, COMMIT acknowledges held: %0d",
             n_drop_resync_first, n_ack_held);
    $display("INFO resyncs ahead of a waiting user command: %0d", n_resync_first);
    $display("INFO resyncs=%0d records=%0d commands=%0d codes 1/2/3/5/6 = %0d/%0d/%0d/%0d/%0d",
             n_resyncs, n_records, n_cmds, n_errors_by_code[1], n_errors_by_code[2],
             n_errors_by_code[3], n_errors_by_code[5], n_errors_by_code[6]);
    $display("INFO SELFTEST_PERIOD rejects=%0d, STATUS self-test counts checked=%0d",
             n_period_rejects, n_status_counts);
    if (n_period_rejects == 0 || n_status_counts == 0)
      fail("SELFTEST_PERIOD rejects or STATUS counts not exercised");
    $display("FIGURE config words accepted a cycle, no record waiting: %.3f (target 1)", fig_rate);
    if (fig_rate < 1.0) fail("config words not accepted one a cycle");
    if (n_errors_by_code[1] == 0 || n_errors_by_code[2] == 0 || n_errors_by_code[3] == 0 || n_errors_by_code[5] == 0
        || n_errors_by_code[6] == 0)
      fail("an error code was not exercised");
    if (errors == 0) $display("PASS tb_fmon_cfg_ctrl seed=%0d", seed);
    else $display("FAIL tb_fmon_cfg_ctrl seed=%0d errors=%0d", seed, errors);
    $finish;
  end

endmodule
