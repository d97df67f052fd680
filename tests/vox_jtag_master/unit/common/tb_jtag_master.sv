// Unit test of vox_jtag_master against doc/vox_jtag_master.rst: a cycle model of
// the engine written from the specification is compared with every output at
// every edge; the tracker is compared with vox_scan's TAP, the target behind
// a pad round-trip delay line, at every rise. +test= selects the stimulus.

module tb_jtag_master;

  `include "vox_jtag_master_defs.vh"

  localparam int CLK_HALF = 5;
  // Not the default, so that the record's type field is seen to follow it.
  localparam logic [3:0] ERR_TYPE = 4'hC;
  localparam logic [31:0] SCAN_IDCODE = 32'h1B5C_A0C3;
  localparam int SCAN_IR_LEN = 5;
  localparam int SCAN_N_BIDIR = 16;
  localparam int SCAN_N_IN = 4;
  localparam int MAX_RT = 1024;
  localparam int MAX_FAIL_LINES = 40;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int RST_MIN = 4;
  localparam int IDLE_TIMEOUT = 400_000;
  localparam logic [3:0] TLR = 4'hF;

  // ------------------------------------------------------------------ DUT
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b0;
  logic scan_rst = 1'b1;
  logic [15:0] cfg_half = 16'd4;
  logic [15:0] cfg_sample_dly = 16'd1;
  logic s_cmd_valid = 1'b0;
  wire s_cmd_ready;
  logic [31:0] s_cmd_data = 32'h0;
  wire m_tdo_valid;
  logic m_tdo_ready = 1'b1;
  wire [31:0] m_tdo_data;
  wire m_err_valid;
  logic m_err_ready = 1'b1;
  wire [31:0] m_err_data;
  logic err_clear = 1'b0;
  wire [3:0] status_tap_state;
  wire status_idle;
  wire status_stalled;
  wire status_error;
  wire tck;
  wire tms;
  wire tdi;
  wire trst_n;
  logic tdo = 1'b1;

  vox_jtag_master #(
      .ERR_EVT_TYPE(ERR_TYPE)
  ) u_dut (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .cfg_half        (cfg_half),
      .cfg_sample_dly  (cfg_sample_dly),
      .s_cmd_valid     (s_cmd_valid),
      .s_cmd_ready     (s_cmd_ready),
      .s_cmd_data      (s_cmd_data),
      .m_tdo_valid     (m_tdo_valid),
      .m_tdo_ready     (m_tdo_ready),
      .m_tdo_data      (m_tdo_data),
      .m_err_valid     (m_err_valid),
      .m_err_ready     (m_err_ready),
      .m_err_data      (m_err_data),
      .err_clear       (err_clear),
      .status_tap_state(status_tap_state),
      .status_idle     (status_idle),
      .status_stalled  (status_stalled),
      .status_error    (status_error),
      .tck             (tck),
      .tms             (tms),
      .tdi             (tdi),
      .trst_n          (trst_n),
      .tdo             (tdo)
  );

  // ------------------------------------------------------------------ target
  // vox_scan at its default parameters; its clk_sys side is reset once at the
  // start only, so that the engine's rst_sys reaches the TAP through trst_n.
  wire scan_tdo;
  wire scan_tdo_oe;
  logic [SCAN_N_BIDIR-1:0] core_o = '0;
  logic [SCAN_N_BIDIR-1:0] core_oe = '0;
  logic [SCAN_N_BIDIR+SCAN_N_IN-1:0] pad_i = '0;

  // Power-up: the board resets the target (trst_n and rst_sys, TCK cycles
  // with TMS = 1 under reset, as vox_scan asks) before the engine owns the
  // TAP; the hand-over is made with both trst_n low, TCK low and TMS = 1.
  bit por_done = 1'b0;
  logic por_tck = 1'b0;
  logic por_trst_n = 1'b1;
  wire scan_tck = por_done ? tck : por_tck;
  wire scan_tms = por_done ? tms : 1'b1;
  wire scan_tdi = por_done ? tdi : 1'b1;
  // trst_n reaches the target 1 ps after the edge (a pad delay): a variable
  // with a declared start value, so that time 0 shows the target no release.
  logic scan_trst_n = 1'b1;
  always @(posedge clk_sys) begin
    #1;
    scan_trst_n = por_done ? trst_n : por_trst_n;
  end

  vox_scan u_scan (
      .tck          (scan_tck),
      .trst_n       (scan_trst_n),
      .tms          (scan_tms),
      .tdi          (scan_tdi),
      .tdo          (scan_tdo),
      .tdo_oe       (scan_tdo_oe),
      .clk_sys      (clk_sys),
      .rst_sys      (scan_rst),
      .core_o       (core_o),
      .core_oe      (core_oe),
      .core_i       (),
      .pad_o        (),
      .pad_oe       (),
      .pad_i        (pad_i),
      .s_cfg_valid  (1'b0),
      .s_cfg_ready  (),
      .s_cfg_data   (32'h0),
      .m_evt_valid  (),
      .m_evt_ready  (1'b1),
      .m_evt_data   (),
      .guard_tripped()
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  // ------------------------------------------------------------------ bookkeeping
  int errors = 0;
  longint posedges = 0;
  string test_name = "stream";

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t edge=%0d %s", $time, posedges + 1, msg);
  endtask

  always @(posedge clk_sys) begin
    posedges++;
    if (posedges > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", posedges);
      $finish;
    end
  end

  // ------------------------------------------------------------------ 1149.1 reference
  // Next state, written from IEEE 1149.1's state diagram with vox_scan's codes.
  function automatic logic [3:0] tap_next(input logic [3:0] state, input logic tms_bit);
    /* verilator no_inline_task */
    case (state)
      JM_TAP_RESET:      return tms_bit ? JM_TAP_RESET : JM_TAP_RUN_IDLE;
      JM_TAP_RUN_IDLE:   return tms_bit ? JM_TAP_SELECT_DR : JM_TAP_RUN_IDLE;
      JM_TAP_SELECT_DR:  return tms_bit ? JM_TAP_SELECT_IR : JM_TAP_CAPTURE_DR;
      JM_TAP_CAPTURE_DR: return tms_bit ? JM_TAP_EXIT1_DR : JM_TAP_SHIFT_DR;
      JM_TAP_SHIFT_DR:   return tms_bit ? JM_TAP_EXIT1_DR : JM_TAP_SHIFT_DR;
      JM_TAP_EXIT1_DR:   return tms_bit ? JM_TAP_UPDATE_DR : JM_TAP_PAUSE_DR;
      JM_TAP_PAUSE_DR:   return tms_bit ? JM_TAP_EXIT2_DR : JM_TAP_PAUSE_DR;
      JM_TAP_EXIT2_DR:   return tms_bit ? JM_TAP_UPDATE_DR : JM_TAP_SHIFT_DR;
      JM_TAP_UPDATE_DR:  return tms_bit ? JM_TAP_SELECT_DR : JM_TAP_RUN_IDLE;
      JM_TAP_SELECT_IR:  return tms_bit ? JM_TAP_RESET : JM_TAP_CAPTURE_IR;
      JM_TAP_CAPTURE_IR: return tms_bit ? JM_TAP_EXIT1_IR : JM_TAP_SHIFT_IR;
      JM_TAP_SHIFT_IR:   return tms_bit ? JM_TAP_EXIT1_IR : JM_TAP_SHIFT_IR;
      JM_TAP_EXIT1_IR:   return tms_bit ? JM_TAP_UPDATE_IR : JM_TAP_PAUSE_IR;
      JM_TAP_PAUSE_IR:   return tms_bit ? JM_TAP_EXIT2_IR : JM_TAP_PAUSE_IR;
      JM_TAP_EXIT2_IR:   return tms_bit ? JM_TAP_UPDATE_IR : JM_TAP_SHIFT_IR;
      default:           return tms_bit ? JM_TAP_SELECT_DR : JM_TAP_RUN_IDLE;  // Update-IR
    endcase
  endfunction

  function automatic bit is_move_target(input logic [3:0] target);
    /* verilator no_inline_task */
    return target == JM_TAP_RESET || target == JM_TAP_RUN_IDLE || target == JM_TAP_SHIFT_DR ||
        target == JM_TAP_SHIFT_IR || target == JM_TAP_PAUSE_DR || target == JM_TAP_PAUSE_IR;
  endfunction

  // The specification's MOVE path table, copied as text (first period left,
  // "-" empty), one row per from-state. Columns: TLR, RTI, Shift-DR,
  // Shift-IR, Pause-DR, Pause-IR.
  function automatic string spec_path(input logic [3:0] from_state, input logic [3:0] target);
    string row;
    int col;
    int field;
    int first;
    case (from_state)
      4'h0:    row = "11111 10 0 11100 010 111010";
      4'h1:    row = "11111 10 010 11100 0 111010";
      4'h2:    row = "11111 110 - 111100 10 1111010";
      4'h3:    row = "11111 110 10 111100 - 1111010";
      4'h4:    row = "11111 10 10100 00 101010 010";
      4'h5:    row = "11111 0 100 1100 1010 11010";
      4'h6:    row = "11111 110 0 111100 10 1111010";
      4'h7:    row = "11111 110 00 100 010 1010";
      4'h8:    row = "11111 10 1100 0 11010 010";
      4'h9:    row = "11111 10 1100 010 11010 0";
      4'hA:    row = "11111 110 11100 - 111010 10";
      4'hB:    row = "11111 110 11100 10 111010 -";
      4'hC:    row = "11111 - 100 1100 1010 11010";
      4'hD:    row = "11111 0 100 1100 1010 11010";
      4'hE:    row = "11111 110 11100 0 111010 10";
      default: row = "11111 0 0100 01100 01010 011010";
    endcase
    case (target)
      JM_TAP_RESET:    col = 0;
      JM_TAP_RUN_IDLE: col = 1;
      JM_TAP_SHIFT_DR: col = 2;
      JM_TAP_SHIFT_IR: col = 3;
      JM_TAP_PAUSE_DR: col = 4;
      default:         col = 5;
    endcase
    // The col-th space-separated field.
    field = 0;
    first = 0;
    for (int i = 0; i <= row.len(); i++) begin
      if (i == row.len() || row[i] == " ") begin
        if (field == col) return row.substr(first, i - 1);
        field++;
        first = i + 1;
      end
    end
    return "";
  endfunction

  function automatic int path_len(input string path);
    /* verilator no_inline_task */
    return path == "-" ? 0 : path.len();
  endfunction

  function automatic logic [6:0] path_bits(input string path);
    /* verilator no_inline_task */
    logic [6:0] bits = '0;
    for (int i = 0; i < path_len(path); i++) bits[i] = path[i] == "1";
    return bits;
  endfunction

  // Breadth-first search over tap_next: the shortest path as text.
  function automatic string bfs_path(input logic [3:0] from_state, input logic [3:0] target);
    /* verilator no_inline_task */
    string reach[16];
    bit seen[16];
    logic [3:0] fifo[16];
    int head = 0;
    int tail = 1;
    for (int s = 0; s < 16; s++) seen[s] = 1'b0;
    seen[from_state] = 1'b1;
    reach[from_state] = "";
    fifo[0] = from_state;
    while (head < tail) begin
      logic [3:0] cur = fifo[head];
      head++;
      for (int t = 0; t < 2; t++) begin
        logic [3:0] nxt = tap_next(cur, t[0]);
        if (!seen[nxt]) begin
          seen[nxt]  = 1'b1;
          reach[nxt] = {reach[cur], t == 1 ? "1" : "0"};
          fifo[tail] = nxt;
          tail++;
        end
      end
    end
    return reach[target] == "" ? "-" : reach[target];
  endfunction

  // Every table entry walks to its target, as short as the search finds, and
  // the same path (the table says each is the unique shortest one).
  task automatic check_path_table();
    logic [3:0] targets[6] = '{
        JM_TAP_RESET,
        JM_TAP_RUN_IDLE,
        JM_TAP_SHIFT_DR,
        JM_TAP_SHIFT_IR,
        JM_TAP_PAUSE_DR,
        JM_TAP_PAUSE_IR
    };
    for (int s = 0; s < 16; s++) begin
      for (int c = 0; c < 6; c++) begin
        string path = spec_path(4'(s), targets[c]);
        logic [3:0] walk = 4'(s);
        for (int i = 0; i < path_len(path); i++) walk = tap_next(walk, path[i] == "1");
        if (walk != targets[c])
          fail($sformatf("spec path %h->%h '%s' ends in %h", s, targets[c], path, walk));
        if (targets[c] == JM_TAP_RESET) begin
          if (path != "11111") fail($sformatf("spec path %h->TLR is '%s'", s, path));
        end else if (path != bfs_path(4'(s), targets[c])) begin
          fail($sformatf(
               "spec path %h->%h '%s', search gives '%s'",
               s,
               targets[c],
               path,
               bfs_path(
                   4'(s), targets[c]
               )
               ));
        end
      end
    end
  endtask

  // ------------------------------------------------------------------ command words
  function automatic int err_code(input logic [31:0] word);
    /* verilator no_inline_task */
    logic [3:0] op = word[31:28];
    logic [4:0] count = word[20:16];
    case (op)
      JM_OP_TMS: begin
        if (count == 0) return 2;
        if ((word & 32'h0EE0_0000) != 0 || count > 16) return 3;
        return 0;
      end
      JM_OP_MOVE: begin
        if ((word & 32'h0EFF_FFF0) != 0 || !is_move_target(word[3:0])) return 3;
        return 0;
      end
      JM_OP_SHIFT: begin
        if (word[15:0] == 0) return 2;
        if ((word & 32'h0FFC_0000) != 0) return 3;
        return 0;
      end
      JM_OP_RUNTEST, JM_OP_TRST: begin
        if (word[15:0] == 0) return 2;
        if ((word & 32'h0EFF_0000) != 0) return 3;
        return 0;
      end
      JM_OP_WAIT: begin
        if (word[15:0] == 0) return 2;
        if ((word & 32'h0FFF_0000) != 0) return 3;
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  function automatic logic [31:0] w_tms(input int count, input logic [15:0] pattern,
                                        input bit level);
    /* verilator no_inline_task */
    return {JM_OP_TMS, 3'b000, level, 3'b000, 5'(count), pattern};
  endfunction
  function automatic logic [31:0] w_move(input logic [3:0] target, input bit level);
    /* verilator no_inline_task */
    return {JM_OP_MOVE, 3'b000, level, 20'h0, target};
  endfunction
  function automatic logic [31:0] w_shift(input int n, input bit capture, input bit exit_last);
    /* verilator no_inline_task */
    return {JM_OP_SHIFT, 10'h0, capture, exit_last, 16'(n)};
  endfunction
  function automatic logic [31:0] w_runtest(input int n, input bit level);
    /* verilator no_inline_task */
    return {JM_OP_RUNTEST, 3'b000, level, 8'h0, 16'(n)};
  endfunction
  function automatic logic [31:0] w_trst(input int n, input bit level);
    /* verilator no_inline_task */
    return {JM_OP_TRST, 3'b000, level, 8'h0, 16'(n)};
  endfunction
  function automatic logic [31:0] w_wait(input int n);
    /* verilator no_inline_task */
    return {JM_OP_WAIT, 12'h0, 16'(n)};
  endfunction

  // ------------------------------------------------------------------ model
  // State after the last edge; stepped once per edge with that edge's inputs.
  typedef enum int {
    SQ_IDLE,
    SQ_PLAN,
    SQ_RUN,
    SQ_WAIT
  } seq_e;
  typedef enum int {
    PH_STOP,
    PH_LOW,
    PH_HIGH
  } phase_e;

  bit md_known = 1'b0;
  bit md_accept;
  bit md_in_valid;
  logic [31:0] md_in_word;
  bit md_in_data;
  int md_data_expect;
  seq_e md_seq;
  logic [3:0] md_op;
  int md_left;
  int md_pos;
  logic [15:0] md_pattern;
  logic [6:0] md_path;
  logic [3:0] md_target;
  bit md_level;
  bit md_exit;
  bit md_capture;
  int md_shift_n;
  bit md_data_valid;
  logic [31:0] md_data_word;
  logic [3:0] md_plan;
  bit md_err_valid;
  logic [31:0] md_err_data;
  bit md_status_error;
  bit md_tck;
  bit md_tms;
  bit md_tdi;
  bit md_trst_n;
  phase_e md_phase;
  longint md_rise_edge;
  longint md_end_edge;
  logic [3:0] md_tracker;
  int md_half;
  int md_dly;
  bit md_pend;
  longint md_sample_edge;
  int md_pend_pos;
  bit md_pend_completes;
  logic [31:0] md_pack;
  bit md_pack_full;
  logic [31:0] md_pack_word;
  bit md_tdo_valid;
  logic [31:0] md_tdo_data;
  bit md_tdo_data_reset;
  bit md_err_data_reset;
  logic tdo_seen[4];

  // Figures and coverage, counted by the model.
  longint n_bits = 0;
  longint n_tdo_words = 0;
  longint n_err_records = 0;
  longint n_target_checks = 0;
  longint n_stall_data = 0;
  longint n_stall_room = 0;
  longint n_clear_at_decode = 0;
  longint n_empty_moves = 0;
  longint n_resets_mid_shift = 0;
  longint n_resets_busy = 0;
  longint n_void_handshakes = 0;

  function automatic bit md_room();
    int words = int'(md_tdo_valid) + int'(md_pack_full) + int'(md_pend && md_pend_completes);
    return words <= 1;
  endfunction

  function automatic bit md_bit_ready();
    if (md_seq != SQ_RUN) return 1'b0;
    if (md_op == JM_OP_SHIFT && !md_data_valid) return 1'b0;
    if (md_op == JM_OP_SHIFT && md_capture && !md_room()) return 1'b0;
    return 1'b1;
  endfunction

  // The loaded command's next bit: tms, tdi, trst_n.
  function automatic logic [2:0] md_cur_bit();
    case (md_op)
      JM_OP_TMS:     return {md_pattern[md_pos], md_level, 1'b1};
      JM_OP_MOVE:    return {md_path[md_pos], md_level, 1'b1};
      JM_OP_SHIFT:   return {md_exit && md_pos == md_shift_n - 1, md_data_word[md_pos%32], 1'b1};
      JM_OP_RUNTEST: return {1'b0, md_level, 1'b1};
      default:       return {1'b1, md_level, 1'b0};  // TRST
    endcase
  endfunction

  function automatic bit md_word_taken();
    if (!md_in_valid) return 1'b0;
    if (md_in_data) return !md_data_valid;
    return md_seq == SQ_IDLE && (err_code(md_in_word) == 0 || !md_err_valid);
  endfunction

  function automatic bit md_ready();
    return md_accept && (!md_in_valid || md_word_taken());
  endfunction

  function automatic bit md_idle();
    return !md_in_valid && md_seq == SQ_IDLE && md_phase == PH_STOP && !md_pend;
  endfunction

  function automatic bit md_stalled();
    return md_seq == SQ_RUN && md_phase == PH_STOP && !md_bit_ready();
  endfunction

  task automatic md_reset();
    md_known = 1'b1;
    md_accept = 1'b0;
    md_in_valid = 1'b0;
    md_data_expect = 0;
    md_seq = SQ_IDLE;
    md_left = 0;
    md_pos = 0;
    md_data_valid = 1'b0;
    md_plan = TLR;
    md_err_valid = 1'b0;
    md_err_data = '0;
    md_err_data_reset = 1'b1;
    md_status_error = 1'b0;
    md_tck = 1'b0;
    md_tms = 1'b1;
    md_tdi = 1'b1;
    md_trst_n = 1'b0;
    md_phase = PH_STOP;
    md_tracker = TLR;
    md_pend = 1'b0;
    md_pack = '0;
    md_pack_full = 1'b0;
    md_tdo_valid = 1'b0;
    md_tdo_data = '0;
    md_tdo_data_reset = 1'b1;
  endtask

  function automatic int eff_half(input logic [15:0] value);
    /* verilator no_inline_task */
    return value < JM_MIN_HALF ? int'(JM_MIN_HALF) : int'(value);
  endfunction
  function automatic int eff_dly(input logic [15:0] value);
    /* verilator no_inline_task */
    return value == 0 ? 1 : int'(value);
  endfunction
  function automatic int min_int(input int a, input int b);
    /* verilator no_inline_task */
    return a < b ? a : b;
  endfunction

  // One edge k of the model: state before k and the inputs at k give the
  // state after k.
  task automatic md_step(input longint k);
    bit hs;
    bit taken;
    bit ready_bit;
    bit high_end;
    bit rise;
    bit start;
    bit stopped;
    bit idle_before;
    bit tdo_taken;
    bit sample;
    bit bad_decode;
    seq_e seq_before;
    logic [2:0] cur;
    if (rst_sys) begin
      if (md_known && s_cmd_valid && md_ready()) n_void_handshakes++;
      if (md_known && !md_idle()) n_resets_busy++;
      if (md_known && md_seq == SQ_RUN && md_op == JM_OP_SHIFT) n_resets_mid_shift++;
      md_reset();
      md_half = eff_half(cfg_half);
      md_dly  = eff_dly(cfg_sample_dly);
      return;
    end
    if (!md_known) return;
    hs = s_cmd_valid && md_ready();
    taken = md_word_taken();
    ready_bit = md_bit_ready();
    stopped = md_phase == PH_STOP;
    high_end = md_phase == PH_HIGH && k == md_end_edge;
    rise = md_phase == PH_LOW && k == md_rise_edge;
    start = ready_bit && (stopped || high_end);
    idle_before = md_idle();
    seq_before = md_seq;
    if (md_stalled()) begin
      if (md_op == JM_OP_SHIFT && !md_data_valid) n_stall_data++;
      else n_stall_room++;
    end

    // TDO side: a take and a sample at this edge.
    tdo_taken = md_tdo_valid && m_tdo_ready;
    sample = md_pend && k == md_sample_edge;
    if (sample) begin
      md_pack[md_pend_pos] = tdo_seen[(k-2)%4];
      md_pend = 1'b0;
    end
    if (sample && md_pend_completes) begin
      if (!md_tdo_valid || tdo_taken) begin
        if (tdo_taken && md_pack_full) fail("model: a word completes with both TDO words held");
        md_tdo_valid = 1'b1;
        md_tdo_data = md_pack;
        md_tdo_data_reset = 1'b0;
      end else begin
        if (md_pack_full) fail("model: a word completes with the packing register full");
        md_pack_full = 1'b1;
        md_pack_word = md_pack;
      end
      md_pack = '0;
    end else if (tdo_taken) begin
      if (md_pack_full) begin
        md_tdo_data  = md_pack_word;
        md_pack_full = 1'b0;
      end else md_tdo_valid = 1'b0;
    end
    if (tdo_taken) n_tdo_words++;

    // Error record register: the take is seen before any decode.
    if (md_err_valid && m_err_ready) begin
      md_err_valid = 1'b0;
      n_err_records++;
    end

    // TCK timer and pins.
    if (start) begin
      cur = md_cur_bit();
      md_tck = 1'b0;
      md_tms = cur[2];
      md_tdi = cur[1];
      md_trst_n = cur[0];
      md_phase = PH_LOW;
      md_rise_edge = k + md_half;
      md_end_edge = k + 2 * md_half;
      if (!cur[0]) md_tracker = TLR;
      md_plan = cur[0] ? tap_next(md_plan, cur[2]) : TLR;
      n_bits++;
      if (md_op == JM_OP_SHIFT) begin
        if (md_capture) begin
          if (md_pend) fail("model: a second sample pending");
          md_pend = 1'b1;
          md_sample_edge = k + md_half + min_int(md_dly, md_half);
          md_pend_pos = md_pos % 32;
          md_pend_completes = md_pos % 32 == 31 || md_pos == md_shift_n - 1;
        end
        if (md_pos % 32 == 31 || md_pos == md_shift_n - 1) md_data_valid = 1'b0;
      end
      md_pos++;
      md_left--;
      if (md_left == 0) md_seq = SQ_IDLE;
    end else if (high_end) begin
      md_tck = 1'b0;
      md_trst_n = 1'b1;
      md_phase = PH_STOP;
    end else if (rise) begin
      md_tck = 1'b1;
      md_phase = PH_HIGH;
      md_tracker = md_trst_n ? tap_next(md_tracker, md_tms) : TLR;
    end else if (md_phase == PH_STOP) begin
      md_trst_n = 1'b1;
    end

    // Sequencer, from its state before the edge.
    bad_decode = 1'b0;
    case (seq_before)
      SQ_PLAN: begin
        string path = md_target == JM_TAP_RESET ? "11111" : spec_path(md_plan, md_target);
        md_left = path_len(path);
        md_path = path_bits(path);
        md_pos  = 0;
        if (md_left == 0) begin
          md_seq = SQ_IDLE;
          n_empty_moves++;
        end else md_seq = SQ_RUN;
      end
      SQ_WAIT: begin
        if (stopped) begin
          md_left--;
          if (md_left == 0) md_seq = SQ_IDLE;
        end
      end
      SQ_IDLE: begin
        if (taken && !md_in_data) begin
          int code = err_code(md_in_word);
          if (code != 0) begin
            bad_decode = 1'b1;
            md_err_valid = 1'b1;
            md_err_data = {ERR_TYPE, 1'b0, 7'(code), md_in_word[31:28], md_in_word[15:0]};
            md_err_data_reset = 1'b0;
          end else begin
            md_op = md_in_word[31:28];
            md_level = md_in_word[JM_TDI_LEVEL_BIT];
            md_pos = 0;
            case (md_op)
              JM_OP_TMS: begin
                md_seq = SQ_RUN;
                md_left = int'(md_in_word[20:16]);
                md_pattern = md_in_word[15:0];
              end
              JM_OP_MOVE: begin
                md_seq = SQ_PLAN;
                md_target = md_in_word[3:0];
              end
              JM_OP_SHIFT: begin
                md_seq = SQ_RUN;
                md_left = int'(md_in_word[15:0]);
                md_shift_n = md_left;
                md_exit = md_in_word[JM_SHIFT_EXIT_BIT];
                md_capture = md_in_word[JM_SHIFT_CAPTURE_BIT];
              end
              JM_OP_WAIT: begin
                md_seq  = SQ_WAIT;
                md_left = int'(md_in_word[15:0]);
              end
              default: begin  // RUNTEST, TRST
                md_seq  = SQ_RUN;
                md_left = int'(md_in_word[15:0]);
              end
            endcase
          end
        end
      end
      default: ;
    endcase
    if (bad_decode) md_status_error = 1'b1;
    else if (err_clear) md_status_error = 1'b0;
    if (bad_decode && err_clear) n_clear_at_decode++;

    // Data register and input register.
    if (taken && md_in_data) begin
      md_data_valid = 1'b1;
      md_data_word  = md_in_word;
    end
    if (taken) md_in_valid = 1'b0;
    if (hs) begin
      md_in_valid = 1'b1;
      md_in_word  = s_cmd_data;
      if (md_data_expect > 0) begin
        md_in_data = 1'b1;
        md_data_expect--;
      end else begin
        md_in_data = 1'b0;
        if (s_cmd_data[31:28] == JM_OP_SHIFT && err_code(s_cmd_data) == 0)
          md_data_expect = (int'(s_cmd_data[15:0]) + 31) / 32;
      end
    end
    md_accept = 1'b1;

    // Settings, loaded at edges before which the engine is idle.
    if (idle_before) begin
      md_half = eff_half(cfg_half);
      md_dly  = eff_dly(cfg_sample_dly);
    end
  endtask

  // ------------------------------------------------------------------ compare
  task automatic compare_outputs();
    if (tck !== md_tck || tms !== md_tms || tdi !== md_tdi || trst_n !== md_trst_n)
      fail($sformatf(
           "pins tck/tms/tdi/trst_n %b%b%b%b, model %b%b%b%b (phase %0d, seq %0d)",
           tck,
           tms,
           tdi,
           trst_n,
           md_tck,
           md_tms,
           md_tdi,
           md_trst_n,
           md_phase,
           md_seq
           ));
    if (s_cmd_ready !== md_ready())
      fail($sformatf("s_cmd_ready %b, model %b", s_cmd_ready, md_ready()));
    if (m_tdo_valid !== md_tdo_valid)
      fail($sformatf("m_tdo_valid %b, model %b", m_tdo_valid, md_tdo_valid));
    else if ((md_tdo_valid || md_tdo_data_reset) && m_tdo_data !== md_tdo_data)
      fail($sformatf("m_tdo_data %08h, model %08h", m_tdo_data, md_tdo_data));
    if (m_err_valid !== md_err_valid)
      fail($sformatf("m_err_valid %b, model %b", m_err_valid, md_err_valid));
    else if ((md_err_valid || md_err_data_reset) && m_err_data !== md_err_data)
      fail($sformatf("m_err_data %08h, model %08h", m_err_data, md_err_data));
    if (status_tap_state !== md_tracker)
      fail($sformatf("status_tap_state %h, model %h", status_tap_state, md_tracker));
    if (status_idle !== md_idle())
      fail($sformatf("status_idle %b, model %b", status_idle, md_idle()));
    if (status_stalled !== md_stalled())
      fail($sformatf("status_stalled %b, model %b", status_stalled, md_stalled()));
    if (status_error !== md_status_error)
      fail($sformatf("status_error %b, model %b", status_error, md_status_error));
  endtask

  // ------------------------------------------------------------------ edge process
  // Runs between edges: every value seen here is the one the next edge
  // samples, and every output is what the last edge loaded.
  int rt_cycles = 1;
  logic [MAX_RT-1:0] tdo_line = '1;
  bit cmd_hs_flag = 1'b0;
  // TDO words taken, for the scenarios that check their content.
  logic [31:0] tdo_got[$];
  longint hs_edges[$];
  longint last_hs_edge = -1;
  longint last_rise_edge = -1;
  longint last_fall_edge = -1;
  longint last_tdo_take_edge = -1;
  // Rise edges seen on the pin while a figure is measured.
  bit log_rises = 1'b0;
  longint rise_log[$];
  bit prev_tck = 1'b0;

  always @(negedge clk_sys) begin
    longint k;
    k = posedges + 1;
    // Pad round trip: the target's TDO (pulled up when not driven) reaches
    // the first synchronizer flop rt_cycles edges after the edge that
    // dropped tck.
    tdo_line = {tdo_line[MAX_RT-2:0], scan_tdo_oe ? scan_tdo : 1'b1};
    tdo = tdo_line[rt_cycles-1];
    tdo_seen[k%4] = tdo;
    if (md_known) compare_outputs();
    if (md_known && por_done) begin
      // The target's TAP equals the tracker after every rise and while
      // trst_n is low.
      if ((tck && !prev_tck) || !trst_n) begin
        n_target_checks++;
        if (u_scan.u_tap_ctrl.state !== status_tap_state)
          fail($sformatf("vox_scan TAP %h, tracker %h", u_scan.u_tap_ctrl.state, status_tap_state));
      end
    end
    if (tck && !prev_tck) begin
      last_rise_edge = k - 1;
      if (log_rises) rise_log.push_back(k - 1);
    end
    if (!tck && prev_tck) last_fall_edge = k - 1;
    prev_tck = tck;
    if (m_tdo_valid && m_tdo_ready && !rst_sys) begin
      last_tdo_take_edge = k;
      tdo_got.push_back(m_tdo_data);
    end
    md_step(k);
    cmd_hs_flag = s_cmd_valid && s_cmd_ready;
    if (cmd_hs_flag && !rst_sys) begin
      last_hs_edge = k;
      hs_edges.push_back(k);
    end
  end

  // ------------------------------------------------------------------ drivers
  logic [31:0] src_q[$];
  int gap_pct = 0;
  int tdo_ready_pct = 100;
  int ready_burst = 1;
  int err_ready_pct = 100;
  int clear_permille = 0;

  always @(posedge clk_sys) begin
    #2;
    if (cmd_hs_flag && src_q.size() > 0) void'(src_q.pop_front());
    if (cmd_hs_flag || src_q.size() == 0) s_cmd_valid = 1'b0;
    if (!s_cmd_valid && src_q.size() > 0 && $urandom_range(0, 99) >= gap_pct) s_cmd_valid = 1'b1;
    s_cmd_data = s_cmd_valid ? src_q[0] : $urandom();
    // The sink decides again on average every ready_burst cycles.
    if ($urandom_range(1, ready_burst) == 1) m_tdo_ready = $urandom_range(0, 99) < tdo_ready_pct;
    m_err_ready = $urandom_range(0, 99) < err_ready_pct;
    err_clear   = $urandom_range(0, 999) < clear_permille;
  end

  // ------------------------------------------------------------------ scenario helpers
  task automatic tick(input int n = 1);
    // Inputs change 3 time units after an edge, before the model's look
    // between edges; tick(0) keeps the time.
    if (n == 0) return;
    repeat (n) @(posedge clk_sys);
    #3;
  endtask

  task automatic do_reset(input int cycles);
    rst_sys = 1'b1;
    src_q.delete();
    tick(cycles);
    rst_sys = 1'b0;
    tdo_got.delete();
  endtask

  // Waits until the stream is used up and the engine idle with its outputs
  // taken.
  task automatic wait_idle(input string what);
    int waited = 0;
    while (!(src_q.size() == 0 && !s_cmd_valid && status_idle && !m_tdo_valid && !m_err_valid)) begin
      tick();
      waited++;
      if (waited > IDLE_TIMEOUT) begin
        fail($sformatf("%s: engine not idle after %0d cycles", what, waited));
        return;
      end
    end
    tick(2);
  endtask

  // While idle. The wait keeps the last rise at least the new HALF before the
  // next period: the bound checker's hold_after_rise compares with the HALF
  // in force now, not the one of that rise (see the half_change scenario).
  task automatic set_cfg(input int half, input int dly);
    cfg_half = 16'(half);
    cfg_sample_dly = 16'(dly);
    tick(eff_half(16'(half)) + 1);
  endtask

  // The largest legal round trip for the effective settings.
  function automatic int rt_limit(input int half, input int dly);
    /* verilator no_inline_task */
    return eff_half(16'(half)) + min_int(eff_dly(16'(dly)), eff_half(16'(half))) - 2;
  endfunction

  // HALF values of the timing scenario: 4, 5, a random one and a large one.
  int halfs[4];

  // Generator's view of the TAP state after the words queued so far.
  logic [3:0] gen_plan = TLR;

  function automatic logic [3:0] walk_word(input logic [3:0] state, input logic [31:0] word);
    /* verilator no_inline_task */
    logic [3:0] walk = state;
    int n = int'(word[15:0]);
    if (err_code(word) != 0) return state;
    case (word[31:28])
      JM_OP_TMS: for (int i = 0; i < int'(word[20:16]); i++) walk = tap_next(walk, word[i]);
      JM_OP_MOVE: walk = word[3:0];
      JM_OP_SHIFT: for (int i = 0; i < n; i++) walk = tap_next(walk, word[16] && i == n - 1);
      JM_OP_RUNTEST: for (int i = 0; i < n; i++) walk = tap_next(walk, 1'b0);
      JM_OP_TRST: walk = TLR;
      default: ;
    endcase
    return walk;
  endfunction

  task automatic push_cmd(input logic [31:0] word);
    src_q.push_back(word);
    gen_plan = walk_word(gen_plan, word);
  endtask

  task automatic push_shift(input int n, input bit capture, input bit exit_last);
    push_cmd(w_shift(n, capture, exit_last));
    for (int i = 0; i < (n + 31) / 32; i++) src_q.push_back($urandom());
  endtask

  task automatic push_shift_data(input int n, input bit capture, input bit exit_last,
                                 input logic [63:0] data);
    push_cmd(w_shift(n, capture, exit_last));
    for (int i = 0; i < (n + 31) / 32; i++) src_q.push_back(data[32*i+:32]);
  endtask

  function automatic logic [3:0] random_target();
    /* verilator no_inline_task */
    logic [3:0] targets[6] = '{
        JM_TAP_RESET,
        JM_TAP_RUN_IDLE,
        JM_TAP_SHIFT_DR,
        JM_TAP_SHIFT_IR,
        JM_TAP_PAUSE_DR,
        JM_TAP_PAUSE_IR
    };
    return targets[$urandom_range(0, 5)];
  endfunction

  // A bad word of a random kind; the record checks that its fields survive.
  function automatic logic [31:0] random_bad_word();
    /* verilator no_inline_task */
    logic [31:0] word = $urandom();
    case ($urandom_range(
        0, 7
    ))
      0: word[31:28] = 4'h0;
      1: word[31:28] = 4'(7 + $urandom_range(0, 8));
      2: word = {JM_OP_TMS, 3'b000, word[24], 3'b000, 5'd0, word[15:0]};
      3: word = {JM_OP_TMS, 3'b000, word[24], 3'b000, 5'(17 + $urandom_range(0, 14)), word[15:0]};
      4: word = {JM_OP_MOVE, 3'b000, word[24], 20'h0, 4'h1};
      5: word = {JM_OP_SHIFT, 10'h0, word[17:16], 16'h0};
      6: word = {4'(JM_OP_RUNTEST + $urandom_range(0, 2)), 12'h0, 16'h0};
      default: begin
        // One reserved bit set in an otherwise good word.
        logic [31:0] good = w_runtest(5, 1'b0);
        case ($urandom_range(
            0, 4
        ))
          0: good = w_tms(3, 16'h5, 1'b1) | (32'h1 << (21 + $urandom_range(0, 2)));
          1: good = w_move(JM_TAP_RUN_IDLE, 1'b0) | (32'h1 << (4 + $urandom_range(0, 19)));
          2: good = w_shift(8, 1'b0, 1'b0) | (32'h1 << (18 + $urandom_range(0, 9)));
          3: good = w_wait(3) | (32'h1 << (16 + $urandom_range(0, 11)));
          default: good = w_trst(2, 1'b1) | (32'h1 << (25 + $urandom_range(0, 2)));
        endcase
        word = good;
      end
    endcase
    return word;
  endfunction

  // One random command of the stream (and its data words), weights by kind.
  task automatic push_random(input int bad_pct, input int max_shift);
    int pick = $urandom_range(0, 99);
    if ($urandom_range(0, 99) < bad_pct) begin
      logic [31:0] bad = random_bad_word();
      push_cmd(bad);
      // A word after a bad SHIFT is a command, even one that looks like data.
      if (bad[31:28] == JM_OP_SHIFT) push_cmd(w_tms(1, 16'(0), 1'b1));
    end else if (pick < 15) begin
      push_cmd(w_tms($urandom_range(1, 16), 16'($urandom()), 1'($urandom())));
    end else if (pick < 35) begin
      // Sometimes the state already reached: an empty path.
      push_cmd(w_move($urandom_range(0, 3) == 0 ? gen_plan : random_target(), 1'($urandom())));
      if (!is_move_target(src_q[$][3:0])) src_q[$][3:0] = JM_TAP_RUN_IDLE;
    end else if (pick < 65) begin
      push_shift($urandom_range(0, 3) == 0 ? $urandom_range(1, max_shift) : $urandom_range(1, 40),
                 1'($urandom_range(0, 3) != 0), 1'($urandom()));
    end else if (pick < 78) begin
      push_cmd(w_runtest($urandom_range(1, 12), 1'($urandom())));
    end else if (pick < 86) begin
      push_cmd(w_trst($urandom_range(1, 3), 1'($urandom())));
    end else begin
      push_cmd(w_wait($urandom_range(1, 40)));
    end
  endtask

  // Random settings: HALF 4, 5 or random (below 4 counts as 4), D anywhere
  // in its range, a round trip inside the rule.
  task automatic random_settings();
    int half;
    int dly;
    case ($urandom_range(
        0, 4
    ))
      0: half = 4;
      1: half = 5;
      2: half = $urandom_range(0, 3);
      default: half = $urandom_range(6, 12);
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: dly = 0;
      1: dly = $urandom_range(1, eff_half(16'(half)));
      2: dly = 16'hFFFF;
      default: dly = $urandom_range(1, 20);
    endcase
    set_cfg(half, dly);
    rt_cycles = $urandom_range(1, rt_limit(half, dly));
  endtask

  // ------------------------------------------------------------------ scenarios
  // stream: random command streams with random gaps, back-pressure and
  // err_clear, settings changed while busy.
  task automatic run_stream();
    for (int s = 0; s < 30; s++) begin
      int n_cmds = $urandom_range(20, 50);
      int stream_half;
      random_settings();
      stream_half = eff_half(cfg_half);
      gap_pct = s % 3 == 0 ? 0 : $urandom_range(5, 60);
      tdo_ready_pct = s % 3 == 0 ? 100 : $urandom_range(10, 90);
      ready_burst = $urandom_range(0, 1) == 0 ? $urandom_range(1, 20) : $urandom_range(100, 1000);
      err_ready_pct = $urandom_range(30, 100);
      clear_permille = $urandom_range(0, 20);
      for (int c = 0; c < n_cmds; c++) push_random(8, 300);
      // Back-pressure while the source has words; setting inputs that
      // change while busy apply only when the engine is idle.
      while (src_q.size() > 0) begin
        tick($urandom_range(1, 40));
        // No larger HALF than the stream's (see set_cfg).
        if (!status_idle && $urandom_range(0, 3) == 0) begin
          cfg_half = 16'($urandom_range(0, stream_half));
          cfg_sample_dly = 16'($urandom_range(0, 14));
          rt_cycles = $urandom_range(1, 2);
        end
      end
      tdo_ready_pct = 100;
      ready_burst = 1;
      err_ready_pct = 100;
      gap_pct = 0;
      wait_idle($sformatf("stream %0d", s));
    end
    if (n_stall_data == 0 || n_stall_room == 0 || n_empty_moves == 0)
      fail($sformatf(
           "stream: a flow case never occurred (data stalls %0d, room stalls %0d, empty moves %0d)",
           n_stall_data,
           n_stall_room,
           n_empty_moves
           ));
  endtask

  // Measures first-rise latency from an idle engine: from the handshake
  // edge of word first_word (an index into hs_edges) to the next rise.
  task automatic latency_check(input string what, input int first_word, input int expect_from_hs);
    longint hs;
    longint before_rise = last_rise_edge;
    int waited = 0;
    while (last_rise_edge == before_rise && waited < 20 * int'(md_half) + 2000) begin
      tick();
      waited++;
    end
    hs = hs_edges.size() > first_word ? hs_edges[first_word] : -1;
    if (last_rise_edge - hs != expect_from_hs)
      fail($sformatf(
           "%s: first rise %0d edges after the handshake, specification %0d",
           what,
           last_rise_edge - hs,
           expect_from_hs
           ));
  endtask

  // TCK periods lost between the rises logged, from the pin: each gap beyond
  // one period of 2H counts as whole dead periods.
  function automatic longint logged_dead_periods(input int half);
    longint dead = 0;
    for (int i = 1; i < rise_log.size(); i++) begin
      longint gap = rise_log[i] - rise_log[i-1];
      if (gap != 2 * half) dead += gap > 2 * half ? (gap - 1) / (2 * half) : 1;
    end
    return dead;
  endfunction

  // Back-to-back commands that send periods, and the shift throughput,
  // both measured on the tck pin.
  task automatic throughput(input int half);
    int n_cmds = half > 100 ? 6 : 40;
    int n_shift = half > 100 ? 64 : 300;
    longint dead;
    real per_bit;
    set_cfg(half, $urandom_range(1, half));
    rt_cycles = 1;
    gap_pct = 0;
    tdo_ready_pct = 100;
    err_ready_pct = 100;
    clear_permille = 0;
    // Leave Test-Logic-Reset first, so that no MOVE is empty.
    push_cmd(w_move(JM_TAP_RUN_IDLE, 1'b0));
    wait_idle("to Run-Test/Idle");
    rise_log.delete();
    log_rises = 1'b1;
    for (int c = 0; c < n_cmds; c++) begin
      logic [3:0] target;
      case ($urandom_range(
          0, 4
      ))
        0: push_cmd(w_tms($urandom_range(1, 16), 16'($urandom()), 1'($urandom())));
        1: begin
          do target = random_target(); while (target == gen_plan && target != JM_TAP_RESET);
          push_cmd(w_move(target, 1'($urandom())));
        end
        2:
        push_shift(half > 100 ? $urandom_range(1, 40) : $urandom_range(1, 100), 1'($urandom()),
                   1'($urandom()));
        3: push_cmd(w_runtest($urandom_range(1, 6), 1'($urandom())));
        default: push_cmd(w_trst($urandom_range(1, 2), 1'($urandom())));
      endcase
    end
    wait_idle($sformatf("back-to-back at HALF %0d", half));
    log_rises = 1'b0;
    dead = logged_dead_periods(half);
    $display(
        "FIGURE dead_tck_periods_between_commands_half_%0d value=%0d target=0 commands=%0d periods=%0d",
        half, dead, n_cmds, rise_log.size());
    if (dead != 0) fail($sformatf("HALF %0d: %0d dead TCK periods between commands", half, dead));
    // A long SHIFT with capture, words always there.
    push_cmd(w_move(JM_TAP_SHIFT_DR, 1'b0));
    wait_idle("to Shift-DR");
    rise_log.delete();
    log_rises = 1'b1;
    push_shift(n_shift, 1'b1, 1'b0);
    wait_idle($sformatf("long SHIFT at HALF %0d", half));
    log_rises = 1'b0;
    if (rise_log.size() != n_shift) begin
      fail($sformatf("long SHIFT of %0d bits: %0d rises", n_shift, rise_log.size()));
    end else begin
      per_bit = real'(rise_log[$] - rise_log[0] + 2 * half) / real'(2 * half * n_shift);
      $display("FIGURE tck_periods_per_shifted_bit_half_%0d value=%.3f target=1 bits=%0d", half,
               per_bit, n_shift);
      if (per_bit != 1.0)
        fail($sformatf("HALF %0d: %.3f TCK periods per shifted bit", half, per_bit));
    end
  endtask

  // Words that send no period between two commands: TCK keeps running while
  // they add up to at most 2H - 2 edges before a TMS (2H - 3 before a SHIFT),
  // and stops one edge beyond. Empty MOVEs take two edges, a first bad word
  // one; the gap between the two commands' rises is measured on the pin.
  task automatic budget_case(input int half, input bit next_shift, input int n_empty,
                             input bit with_bad);
    int edges = 2 * n_empty + int'(with_bad);
    int limit = next_shift ? 2 * half - 3 : 2 * half - 2;
    int expect_gap = edges <= limit ? 2 * half : 2 * half + edges - limit;
    longint gap;
    push_cmd(w_move(JM_TAP_RUN_IDLE, 1'b0));
    wait_idle("to Run-Test/Idle");
    rise_log.delete();
    log_rises = 1'b1;
    push_cmd(w_tms(1, 16'h0, 1'b0));
    for (int i = 0; i < n_empty; i++) push_cmd(w_move(JM_TAP_RUN_IDLE, 1'b0));
    if (with_bad) push_cmd(32'h0);
    if (next_shift) push_shift(1, 1'b0, 1'b0);
    else push_cmd(w_tms(1, 16'h0, 1'b0));
    wait_idle("budget");
    log_rises = 1'b0;
    if (rise_log.size() != 2) begin
      fail($sformatf("budget: %0d rises, expected 2", rise_log.size()));
      return;
    end
    gap = rise_log[1] - rise_log[0];
    if (gap != expect_gap)
      fail($sformatf(
           "HALF %0d: %0d edges of words without periods before a %s: rises %0d apart, expected %0d",
           half,
           edges,
           next_shift ? "SHIFT" : "TMS",
           gap,
           expect_gap
           ));
  endtask

  task automatic run_budget(input int half);
    // Inside, at the limit and one edge beyond it (2H - 2 is even, 2H - 3
    // odd), for both kinds of next command.
    int tms_empty = (2 * half - 2) / 2;
    int shift_empty = (2 * half - 3) / 2;
    budget_case(half, 1'b0, tms_empty, 1'b0);
    budget_case(half, 1'b0, tms_empty, 1'b1);
    budget_case(half, 1'b1, shift_empty, 1'b0);
    budget_case(half, 1'b1, shift_empty, 1'b1);
    budget_case(half, 1'b1, shift_empty + 1, 1'b0);
  endtask

  // timing: the latency table, WAIT while a period runs, restart after a
  // missing data word and after TDO room; then back to back and the shift
  // throughput; each at HALF 4, 5, a random value and 300.
  task automatic run_timing();
    int half;
    int n_wait;
    longint mark;
    longint fall;
    int base;
    gap_pct = 0;
    tdo_ready_pct = 100;
    for (int pass = 0; pass < 4; pass++) begin
      half = halfs[pass];
      set_cfg(half, 1);
      $display("timing pass %0d: HALF %0d from edge %0d", pass, half, posedges);
      tick(2);
      base = hs_edges.size();
      push_cmd(w_tms(3, 16'h0, 1'b0));
      latency_check("TMS from idle", base, 2 + half);
      wait_idle("TMS");
      base = hs_edges.size();
      push_cmd(w_runtest(2, 1'b1));
      latency_check("RUNTEST from idle", base, 2 + half);
      wait_idle("RUNTEST");
      base = hs_edges.size();
      push_cmd(w_trst(1, 1'b0));
      latency_check("TRST from idle", base, 2 + half);
      wait_idle("TRST");
      base = hs_edges.size();
      push_cmd(w_move(JM_TAP_SHIFT_IR, 1'b0));
      latency_check("MOVE from idle", base, 3 + half);
      wait_idle("MOVE");
      // A SHIFT with its data word right behind it: h + 3.
      base = hs_edges.size();
      push_shift(5, 1'b0, 1'b1);
      latency_check("SHIFT from idle, source never empty", base, 3 + half);
      wait_idle("SHIFT");
      // First data word late: d + 2 from the data word's handshake.
      push_cmd(w_shift(40, 1'b0, 1'b0));
      tick(10 + $urandom_range(0, 20));
      src_q.push_back($urandom());
      latency_check("SHIFT first period after a late data word", hs_edges.size(), 2 + half);
      // Second data word missing: TCK stops low, restarts at d + 2.
      repeat (80 * half) begin
        tick();
        if (status_stalled) break;
      end
      tick($urandom_range(3, 30));
      if (!status_stalled || tck) fail("SHIFT without its data word: not stalled with TCK low");
      src_q.push_back($urandom());
      latency_check("SHIFT restart after a missing data word", hs_edges.size(), 2 + half);
      wait_idle("late data");
      // WAIT from idle, then TMS: w + N + 2 from the WAIT's decode at h + 1.
      n_wait = $urandom_range(1, 30);
      base   = hs_edges.size();
      push_cmd(w_wait(n_wait));
      push_cmd(w_tms(1, 16'h1, 1'b1));
      latency_check("TMS behind WAIT from idle", base, 1 + n_wait + 2 + half);
      wait_idle("WAIT");
      // WAIT decoded while a period runs: TCK low N + 2 + H before the rise.
      mark = last_rise_edge;
      push_cmd(w_tms(1, 16'h1, 1'b1));
      push_cmd(w_wait(n_wait));
      push_cmd(w_tms(1, 16'h1, 1'b1));
      while (last_rise_edge == mark) tick();
      while (last_fall_edge < last_rise_edge) tick();
      fall = last_fall_edge;
      mark = last_rise_edge;
      while (last_rise_edge == mark) tick();
      if (last_rise_edge - fall != n_wait + 2 + half)
        fail($sformatf(
             "WAIT %0d while a period runs: TCK low %0d cycles, specification %0d",
             n_wait,
             last_rise_edge - fall,
             n_wait + 2 + half
             ));
      wait_idle("WAIT while a period runs");
      // TDO room: both words held stop TCK; one take at t restarts it at t + 1.
      push_cmd(w_move(JM_TAP_SHIFT_DR, 1'b0));
      wait_idle("to Shift-DR");
      tdo_ready_pct = 0;
      push_shift(200, 1'b1, 1'b0);
      repeat (200 * half) begin
        tick();
        if (status_stalled && m_tdo_valid) break;
      end
      tick($urandom_range(2, 20));
      if (!status_stalled || tck) fail("SHIFT with both TDO words held: not stalled with TCK low");
      mark = last_rise_edge;
      tdo_ready_pct = 100;
      tick(1);
      tdo_ready_pct = 0;
      while (last_rise_edge == mark) tick();
      if (last_rise_edge - last_tdo_take_edge != 1 + half)
        fail($sformatf(
             "TDO room: rise %0d edges after the take, specification %0d",
             last_rise_edge - last_tdo_take_edge,
             1 + half
             ));
      tdo_ready_pct = 100;
      wait_idle("room");
    end
    // Settings changed while busy wait for idle: the SHIFT keeps HALF 4 and
    // its sample delay, the TMS after it takes the new values.
    set_cfg(4, 3);
    push_cmd(w_move(JM_TAP_SHIFT_DR, 1'b0));
    push_shift(100, 1'b1, 1'b0);
    tick(20);
    cfg_half = 16'(9 + $urandom_range(0, 20));
    cfg_sample_dly = 16'($urandom_range(0, 40));
    wait_idle("settings changed while busy");
    tick(eff_half(cfg_half) + 1);
    rise_log.delete();
    log_rises = 1'b1;
    push_cmd(w_tms(2, 16'h1, 1'b1));
    wait_idle("TMS with the new HALF");
    log_rises = 1'b0;
    if (rise_log.size() != 2 || rise_log[1] - rise_log[0] != 2 * eff_half(cfg_half))
      fail($sformatf("new HALF %0d not in force after idle", eff_half(cfg_half)));
    foreach (halfs[i]) throughput(halfs[i]);
    for (int pass = 0; pass < 3; pass++) begin
      set_cfg(halfs[pass], 1);
      run_budget(halfs[pass]);
    end
  endtask


  // tdo: vox_scan's IDCODE, IR capture and BYPASS through the delay line, at
  // the round-trip limit RT + 2 = H + min(D, H) and one cycle beyond it.
  task automatic scan_at_limit(input int half, input int dly);
    int rt_in = rt_limit(half, dly);
    logic [31:0] d0;
    logic [31:0] d1;
    for (int outside = 0; outside < 2; outside++) begin
      set_cfg(half, dly);
      rt_cycles = rt_in + outside;
      tdo_got.delete();
      d0 = $urandom();
      d1 = $urandom();
      push_cmd(w_move(JM_TAP_RESET, 1'b1));
      push_cmd(w_move(JM_TAP_SHIFT_DR, 1'b0));
      push_cmd(w_shift(64, 1'b1, 1'b1));
      src_q.push_back(d0);
      src_q.push_back(d1);
      wait_idle("IDCODE scan");
      if (tdo_got.size() != 2) begin
        fail($sformatf("IDCODE scan: %0d TDO words, expected 2", tdo_got.size()));
        continue;
      end
      if (outside == 0) begin
        if (tdo_got[0] !== SCAN_IDCODE || tdo_got[1] !== d0)
          fail($sformatf(
               "HALF %0d D %0d RT %0d (inside the rule): IDCODE scan %08h %08h, expected %08h %08h",
               half,
               dly,
               rt_cycles,
               tdo_got[0],
               tdo_got[1],
               SCAN_IDCODE,
               d0
               ));
        // IR capture 00001 (guard not tripped), then BYPASS: one 0, then TDI.
        tdo_got.delete();
        push_cmd(w_move(JM_TAP_SHIFT_IR, 1'b0));
        push_shift_data(SCAN_IR_LEN, 1'b1, 1'b1, {32'h0, 32'h1F});
        push_cmd(w_move(JM_TAP_SHIFT_DR, 1'b0));
        push_shift_data(40, 1'b1, 1'b1, {d1, d0});
        push_cmd(w_move(JM_TAP_SHIFT_IR, 1'b0));
        push_shift_data(SCAN_IR_LEN, 1'b1, 1'b1, {32'h0, 32'h1});
        push_cmd(w_move(JM_TAP_RUN_IDLE, 1'b0));
        wait_idle("IR and BYPASS scans");
        if (tdo_got.size() != 4)
          fail($sformatf("IR/BYPASS scans: %0d TDO words, expected 4", tdo_got.size()));
        else if (tdo_got[0] !== 32'h1 || tdo_got[1] !== {d0[30:0], 1'b0} ||
                 tdo_got[2] !== {24'h0, d1[6:0], d0[31]} || tdo_got[3] !== 32'h1)
          fail($sformatf(
               "HALF %0d D %0d RT %0d: IR %08h BYPASS %08h %08h IR %08h",
               half,
               dly,
               rt_cycles,
               tdo_got[0],
               tdo_got[1],
               tdo_got[2],
               tdo_got[3]
               ));
        $display("round trip HALF %0d D %0d: RT %0d reads IDCODE %08h, IR capture and BYPASS",
                 half, dly, rt_cycles, tdo_got.size() > 0 ? SCAN_IDCODE : 32'h0);
      end else begin
        // One cycle beyond the rule every bit after a falling edge is the
        // previous period's TDO.
        if (tdo_got[0][31:1] !== SCAN_IDCODE[30:0] || tdo_got[1] !== {d0[30:0], SCAN_IDCODE[31]})
          fail($sformatf(
               "HALF %0d D %0d RT %0d (outside): %08h %08h, expected each bit one period late",
               half,
               dly,
               rt_cycles,
               tdo_got[0],
               tdo_got[1]
               ));
        $display(
            "round trip HALF %0d D %0d: RT %0d (one beyond the rule) reads %08h for IDCODE %08h",
            half, dly, rt_cycles, tdo_got[0], SCAN_IDCODE);
      end
    end
  endtask

  task automatic run_tdo();
    int half;
    gap_pct = 0;
    tdo_ready_pct = 100;
    scan_at_limit(4, 0);
    scan_at_limit(4, 2);
    scan_at_limit(4, 4);
    scan_at_limit(4, 16'hFFFF);
    scan_at_limit(5, 1);
    scan_at_limit(5, 5);
    half = $urandom_range(6, 40);
    scan_at_limit(half, $urandom_range(1, half + 3));
    scan_at_limit(300, 300);
    // Random TDO and back-pressure through the same checks at rt 1.
    set_cfg(4, 3);
    rt_cycles = 1;
    tdo_ready_pct = 30;
    gap_pct = 20;
    for (int c = 0; c < 60; c++) push_random(0, 200);
    tdo_ready_pct = 100;
    gap_pct = 0;
    wait_idle("random with back-pressure");
  endtask

  // errors: every error code, records under back-pressure, bad words in a
  // row, err_clear at the decode edge, bad words change no pin.
  task automatic run_errors();
    logic [3:0] tms_before;
    logic [3:0] tdi_before;
    longint rise_before;
    set_cfg(4, 1);
    gap_pct = 0;
    // Each kind once, then a run of bad words only: no period, no pin change.
    push_cmd(w_move(JM_TAP_RUN_IDLE, 1'b0));
    wait_idle("to Run-Test/Idle");
    tms_before  = 4'(tms);
    tdi_before  = 4'(tdi);
    rise_before = last_rise_edge;
    push_cmd(32'h0000_0000);
    push_cmd(32'h7123_4567);
    push_cmd(32'hF000_FFFF);
    push_cmd(w_tms(0, 16'hFFFF, 1'b1));
    push_cmd(w_tms(17, 16'hFFFF, 1'b0));
    push_cmd(w_tms(31, 16'h1234, 1'b0));
    push_cmd(w_tms(4, 16'hF, 1'b0) | 32'h0020_0000);
    push_cmd(w_move(4'h1, 1'b1));
    push_cmd(w_move(JM_TAP_SHIFT_DR, 1'b0) | 32'h0000_0010);
    push_cmd(w_shift(0, 1'b1, 1'b1));
    push_cmd(w_shift(70, 1'b1, 1'b0) | 32'h0800_0000);
    push_cmd(w_runtest(0, 1'b1));
    push_cmd(w_trst(0, 1'b0));
    push_cmd(w_trst(3, 1'b0) | 32'h0001_0000);
    push_cmd(w_wait(0));
    push_cmd(w_wait(5) | 32'h0100_0000);
    for (int i = 0; i < 30; i++) push_cmd(random_bad_word());
    wait_idle("bad words only");
    if (last_rise_edge != rise_before || 4'(tms) != tms_before || 4'(tdi) != tdi_before)
      fail("bad words changed a pin");
    if (!status_error) fail("status_error not set by bad words");
    clear_permille = 1000;
    tick(2);
    clear_permille = 0;
    tick(2);
    if (status_error) fail("status_error not cleared by err_clear");
    // A bad SHIFT is one word: the words after it are commands.
    push_cmd(w_shift(0, 1'b0, 1'b0));
    push_cmd(w_runtest(3, 1'b1));
    push_cmd(w_shift(40, 1'b0, 1'b0) | 32'h0004_0000);
    push_cmd(w_tms(2, 16'h3, 1'b0));
    wait_idle("words after bad SHIFTs");
    // Mixed streams: record sink slow, err_clear often.
    for (int s = 0; s < 12; s++) begin
      random_settings();
      err_ready_pct = $urandom_range(5, 60);
      clear_permille = 300;
      gap_pct = $urandom_range(0, 30);
      tdo_ready_pct = $urandom_range(50, 100);
      for (int c = 0; c < 50; c++) push_random(50, 60);
      tick(200);
      err_ready_pct = 100;
      tdo_ready_pct = 100;
      gap_pct = 0;
      wait_idle($sformatf("error stream %0d", s));
      clear_permille = 0;
    end
    if (n_clear_at_decode == 0) fail("err_clear never met a bad decode at the same edge");
    if (n_err_records < 100) fail($sformatf("only %0d error records", n_err_records));
  endtask

  // reset: rst_sys in operation, mostly in the middle of a SHIFT, also in
  // TRST, WAIT and with TDO words held; then a fresh stream.
  task automatic run_reset();
    for (int r = 0; r < 32; r++) begin
      int waited = 0;
      random_settings();
      gap_pct = $urandom_range(0, 30);
      tdo_ready_pct = $urandom_range(20, 100);
      ready_burst = $urandom_range(1, 200);
      err_ready_pct = $urandom_range(20, 100);
      clear_permille = 5;
      for (int c = 0; c < 30; c++) push_random(10, 150);
      case (r % 4)
        0, 1: begin
          while (!(md_seq == SQ_RUN && md_op == JM_OP_SHIFT) && waited < 20000) begin
            tick();
            waited++;
          end
          tick($urandom_range(0, 4 * eff_half(cfg_half)));
        end
        2: tick($urandom_range(1, 30));
        default: tick($urandom_range(30, 3000));
      endcase
      do_reset(RST_MIN + $urandom_range(0, 8));
      tdo_ready_pct = 100;
      ready_burst = 1;
      err_ready_pct = 100;
      gap_pct = 0;
      gen_plan = TLR;
      tick($urandom_range(0, 3));
      // After the reset the TAP is in Test-Logic-Reset: a fresh stream.
      push_cmd(w_move(JM_TAP_SHIFT_DR, 1'b0));
      push_cmd(w_shift(32, 1'b1, 1'b1));
      src_q.push_back($urandom());
      for (int c = 0; c < 5; c++) push_random(10, 40);
      wait_idle($sformatf("after reset %0d", r));
    end
    if (n_resets_mid_shift < 12)
      fail($sformatf("only %0d resets in the middle of a SHIFT", n_resets_mid_shift));
  endtask

  // half_change: HALF raised while idle, the next period starting less than
  // the new HALF after the last rise of the old one.
  task automatic run_half_change();
    gap_pct = 0;
    set_cfg(4, 1);
    for (int i = 0; i < 8; i++) begin
      push_cmd(w_tms(2, 16'h3, 1'b1));
      wait_idle("HALF 4 TMS");
      cfg_half = 16'(20 + i);
      push_cmd(w_tms(2, 16'h0, 1'b0));
      wait_idle("HALF 20 TMS");
      cfg_half = 16'd4;
      tick(2);
    end
  endtask

  initial begin
    if ($value$plusargs("test=%s", test_name)) begin
    end
    $display("tb_jtag_master test=%s", test_name);
    check_path_table();
    // Random initial state first. Then the target's power-up reset, the
    // engine's reset during it, the hand-over of the TAP, and the engine's
    // release after at least RST_MIN cycles.
    tick(1);
    por_trst_n = 1'b0;
    tick($urandom_range(0, 5));
    rst_sys = 1'b1;
    repeat (10) begin
      tick(4);
      por_tck = ~por_tck;
    end
    scan_rst = 1'b0;
    tick(6);
    por_done = 1'b1;
    tick(RST_MIN + $urandom_range(0, 6));
    rst_sys = 1'b0;
    tick(3);
    halfs = '{4, 5, $urandom_range(6, 40), 300};
    // +test= takes one scenario or several, comma-separated, run in order.
    begin
      string rest;
      rest = {test_name, ","};
      while (rest.len() > 0) begin
        int comma;
        string name;
        comma = 0;
        while (rest[comma] != ",") comma++;
        name = rest.substr(0, comma - 1);
        rest = rest.substr(comma + 1, rest.len() - 1);
        $display("scenario %s from edge %0d", name, posedges);
        // Each scenario starts from a quiet source and sinks.
        gap_pct = 0;
        tdo_ready_pct = 100;
        ready_burst = 1;
        err_ready_pct = 100;
        clear_permille = 0;
        tick(2);
        case (name)
          "stream": run_stream();
          "timing": run_timing();
          "tdo": run_tdo();
          "errors": run_errors();
          "reset": run_reset();
          "half_change": run_half_change();
          default: fail($sformatf("unknown scenario %s", name));
        endcase
      end
    end
    if (n_target_checks == 0) fail("the target's TAP was never compared with the tracker");
    $display("checked: %0d periods, %0d TDO words, %0d error records, %0d target TAP compares",
             n_bits, n_tdo_words, n_err_records, n_target_checks);
    $display("cycles stalled: %0d for data, %0d for TDO room; %0d empty MOVEs", n_stall_data,
             n_stall_room, n_empty_moves);
    $display("err_clear at a bad decode: %0d; resets while busy: %0d, in a SHIFT: %0d",
             n_clear_at_decode, n_resets_busy, n_resets_mid_shift);
    $display("handshakes at an edge that samples rst_sys (void): %0d", n_void_handshakes);
    if (errors == 0) $display("PASS tb_jtag_master test=%s", test_name);
    else $display("FAIL tb_jtag_master test=%s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
