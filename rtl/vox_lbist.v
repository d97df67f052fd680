// vox_lbist: power-on pin-loopback self-test sequencer, driving the TAP of
// an IEEE 1149.1 target through the common JTAG master engine. Top level:
// ports, parameters, elaboration-time checks and unit instances only. See
// doc/vox_lbist.rst for the program, the patterns, the results and timing.

module vox_lbist #(
    parameter integer               N_BIDIR           = 16,
    parameter integer               N_IN              = 4,
    parameter integer               IR_LEN            = 5,
    parameter         [       31:0] IDCODE            = 32'h1B5C_A0C3,
    parameter         [ IR_LEN-1:0] IDCODE_OP         = {{(IR_LEN - 1) {1'b0}}, 1'b1},
    parameter         [ IR_LEN-1:0] SAMPLE_OP         = {{(IR_LEN - 2) {1'b0}}, 2'b10},
    parameter         [ IR_LEN-1:0] EXTEST_OP         = {{(IR_LEN - 3) {1'b0}}, 3'b110},
    parameter integer               IR_GUARD_BIT      = 2,
    parameter         [N_BIDIR-1:0] SAFE_O            = {N_BIDIR{1'b0}},
    parameter         [N_BIDIR-1:0] RESET_DRIVE_MASK  = {N_BIDIR{1'b0}},
    parameter integer               RESET_HALF        = 4,
    parameter integer               RESET_SAMPLE_DLY  = 4,
    parameter integer               RESET_PATTERN_SET = 1,
    parameter integer               AUTO_START        = 0,
    parameter integer               CLK_STOP_CYCLES   = 16
) (
    // System clock and synchronous reset
    input  wire        clk_sys,
    input  wire        rst_sys,
    // External TAP pins
    input  wire        ext_tck,
    input  wire        ext_tms,
    input  wire        ext_tdi,
    input  wire        ext_trst_n,
    output wire        ext_tdo,
    output wire        ext_tdo_oe,
    // Target TAP pins
    output wire        tgt_tck,
    output wire        tgt_tms,
    output wire        tgt_tdi,
    output wire        tgt_trst_n,
    input  wire        tgt_tdo,
    input  wire        tgt_tdo_oe,
    input  wire        tgt_guard_tripped,
    // Config word stream
    input  wire        s_cfg_valid,
    output wire        s_cfg_ready,
    input  wire [31:0] s_cfg_data,
    // Event record stream
    output wire        m_evt_valid,
    input  wire        m_evt_ready,
    output wire [31:0] m_evt_data,
    // Result levels
    output wire        lbist_busy,
    output wire        lbist_done,
    output wire        lbist_pass
);

  `include "vox_jtag_master_defs.vh"
  `include "vox_lbist_defs.vh"

  localparam [IR_LEN-1:0] BYPASS_OP = {IR_LEN{1'b1}};
  localparam integer MIN_IR_LEN = 3;
  localparam integer MAX_IR_LEN = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer MAX_HALF = (1 << LB_HALF_WIDTH) - 1;
  localparam integer SYNC_STAGES = 2;
  // Record streams into evt_arb: results, engine errors, config.
  localparam integer EVT_ARB_INPUTS = 3;

  // Elaboration-time parameter checks. Verilog-2005 has no $error in a
  // generate block, so an illegal setting instances a module that does not
  // exist and whose name states the rule.
  generate
    if (N_BIDIR < 1 || N_BIDIR > LB_MAX_PINS) begin : g_bad_n_bidir
      vox_lbist_param_error_n_bidir_must_be_1_to_256 u_param_error ();
    end
    if (N_IN < 0 || N_IN > LB_MAX_IN) begin : g_bad_n_in
      vox_lbist_param_error_n_in_must_be_0_to_256 u_param_error ();
    end
    if (IR_LEN < MIN_IR_LEN || IR_LEN > MAX_IR_LEN) begin : g_bad_ir_len
      vox_lbist_param_error_ir_len_must_be_3_to_20 u_param_error ();
    end
    if (IDCODE[0] != 1'b1) begin : g_bad_idcode
      vox_lbist_param_error_idcode_bit0_must_be_1 u_param_error ();
    end
    if (IDCODE_OP == SAMPLE_OP || IDCODE_OP == EXTEST_OP || SAMPLE_OP == EXTEST_OP)
    begin : g_opcode_clash
      vox_lbist_param_error_opcodes_must_be_distinct u_param_error ();
    end
    if (IDCODE_OP == BYPASS_OP || SAMPLE_OP == BYPASS_OP || EXTEST_OP == BYPASS_OP)
    begin : g_opcode_bypass
      vox_lbist_param_error_opcodes_must_not_be_all_ones u_param_error ();
    end
    if (EXTEST_OP == {IR_LEN{1'b0}}) begin : g_extest_zero
      vox_lbist_param_error_extest_op_must_not_be_all_zeros u_param_error ();
    end
    if (IR_GUARD_BIT != -1 && (IR_GUARD_BIT < 2 || IR_GUARD_BIT > IR_LEN - 1))
    begin : g_bad_guard_bit
      vox_lbist_param_error_ir_guard_bit_must_be_2_to_ir_len_minus_1_or_minus_1 u_param_error ();
    end
    if (RESET_HALF < LB_MIN_HALF || RESET_HALF > MAX_HALF) begin : g_bad_half
      vox_lbist_param_error_reset_half_must_be_4_to_65535 u_param_error ();
    end
    if (RESET_SAMPLE_DLY < LB_MIN_SAMPLE_DLY || RESET_SAMPLE_DLY > MAX_HALF)
    begin : g_bad_sample_dly
      vox_lbist_param_error_reset_sample_dly_must_be_1_to_65535 u_param_error ();
    end
    if (RESET_PATTERN_SET < 1 || RESET_PATTERN_SET > 3) begin : g_bad_pattern_set
      vox_lbist_param_error_reset_pattern_set_must_be_1_to_3 u_param_error ();
    end
    if (AUTO_START != 0 && AUTO_START != 1) begin : g_bad_auto_start
      vox_lbist_param_error_auto_start_must_be_0_or_1 u_param_error ();
    end
  endgenerate

  wire [  N_BIDIR-1:0] drive_mask;
  wire [         15:0] half;
  wire [         15:0] sample_dly;
  wire [          1:0] pattern_set;
  wire                 start_cmd;
  wire                 abort_cmd;
  wire [          9:0] tdi_number;
  wire [  N_BIDIR-1:0] tdi_pattern;
  wire [          9:0] judge_number;
  wire [  N_BIDIR-1:0] judge_pattern;
  wire                 stop;
  wire                 integrity_judged;
  wire                 ext_ir_judged;
  wire                 check_idle;
  wire                 own_req;
  wire                 granted;
  wire                 released;
  wire                 not_ext;
  wire                 cmd_valid;
  wire                 cmd_ready;
  wire [         31:0] cmd_data;
  wire                 tdo_valid;
  wire [         31:0] tdo_data;
  wire                 eng_idle;
  wire [          3:0] eng_tap_state;
  wire                 eng_tck;
  wire                 eng_tms;
  wire                 eng_tdi;
  wire                 eng_trst_n;
  wire                 run_start;
  wire [          1:0] start_src;
  wire                 run_end;
  wire                 watch_guard;
  wire [         19:0] run_cycles;
  wire                 guard_level;
  wire [          3:0] cause;
  wire [          9:0] first_fail;
  wire [          8:0] fail_count;
  wire [2*N_BIDIR-1:0] kinds;
  wire [         31:0] idcode_seen;
  wire [   IR_LEN-1:0] ir_seen;
  wire                 sending;
  wire                 result_rec_valid;
  wire                 result_rec_ready;
  wire [         31:0] result_rec_data;
  wire                 eng_rec_valid;
  wire                 eng_rec_ready;
  wire [         31:0] eng_rec_data;
  wire                 cfg_rec_valid;
  wire                 cfg_rec_ready;
  wire [         31:0] cfg_rec_data;

  vox_lbist_cfg_ctrl #(
      .N_BIDIR          (N_BIDIR),
      .IR_LEN           (IR_LEN),
      .RESET_DRIVE_MASK (RESET_DRIVE_MASK),
      .RESET_HALF       (RESET_HALF),
      .RESET_SAMPLE_DLY (RESET_SAMPLE_DLY),
      .RESET_PATTERN_SET(RESET_PATTERN_SET)
  ) u_cfg_ctrl (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data (s_cfg_data),
      .busy       (lbist_busy),
      .run_end    (run_end),
      .done       (lbist_done),
      .pass       (lbist_pass),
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
      .m_rec_valid(cfg_rec_valid),
      .m_rec_ready(cfg_rec_ready),
      .m_rec_data (cfg_rec_data)
  );

  vox_lbist_pattern #(
      .N_BIDIR(N_BIDIR)
  ) u_tdi_pattern (
      .pattern_set(pattern_set),
      .number     (tdi_number),
      .pattern    (tdi_pattern)
  );

  vox_lbist_pattern #(
      .N_BIDIR(N_BIDIR)
  ) u_judge_pattern (
      .pattern_set(pattern_set),
      .number     (judge_number),
      .pattern    (judge_pattern)
  );

  wire done_level;

  vox_lbist_seq #(
      .N_BIDIR   (N_BIDIR),
      .N_IN      (N_IN),
      .IR_LEN    (IR_LEN),
      .IDCODE_OP (IDCODE_OP),
      .SAMPLE_OP (SAMPLE_OP),
      .EXTEST_OP (EXTEST_OP),
      .SAFE_O    (SAFE_O),
      .AUTO_START(AUTO_START)
  ) u_seq (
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
      .s_cmd_valid     (cmd_valid),
      .s_cmd_ready     (cmd_ready),
      .s_cmd_data      (cmd_data),
      .eng_idle        (eng_idle),
      .eng_tap_state   (eng_tap_state),
      .busy            (lbist_busy),
      .done            (done_level),
      .run_start       (run_start),
      .start_src       (start_src),
      .run_end         (run_end),
      .watch_guard     (watch_guard),
      // Only the bound checker looks at the pattern-scan phase.
      /* verilator lint_off PINCONNECTEMPTY */
      .in_patterns     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .run_cycles      (run_cycles)
  );

  // The engine's error status is sticky for the run; each start clears it.
  vox_jtag_master #(
      .ERR_EVT_TYPE(LB_ENGINE_ERR_TYPE)
  ) u_engine (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .cfg_half        (half),
      .cfg_sample_dly  (sample_dly),
      .s_cmd_valid     (cmd_valid),
      .s_cmd_ready     (cmd_ready),
      .s_cmd_data      (cmd_data),
      .m_tdo_valid     (tdo_valid),
      .m_tdo_ready     (1'b1),
      .m_tdo_data      (tdo_data),
      .m_err_valid     (eng_rec_valid),
      .m_err_ready     (eng_rec_ready),
      .m_err_data      (eng_rec_data),
      .err_clear       (run_start),
      .status_tap_state(eng_tap_state),
      .status_idle     (eng_idle),
      // The sequencer never lets the engine stall (words are offered at
      // once, TDO always taken) and a bad word shows as an ENGINE_ERROR
      // record, so neither status level is needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .status_stalled  (),
      .status_error    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .tck             (eng_tck),
      .tms             (eng_tms),
      .tdi             (eng_tdi),
      .trst_n          (eng_trst_n),
      .tdo             (tgt_tdo)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_guard_sync (
      .clk(clk_sys),
      .d  (tgt_guard_tripped),
      .q  (guard_level)
  );

  vox_lbist_check #(
      .N_BIDIR     (N_BIDIR),
      .N_IN        (N_IN),
      .IR_LEN      (IR_LEN),
      .IDCODE      (IDCODE),
      .IR_GUARD_BIT(IR_GUARD_BIT)
  ) u_check (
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
      .abort_hit       (abort_cmd),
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

  vox_lbist_tap_sel #(
      .CLK_STOP_CYCLES(CLK_STOP_CYCLES)
  ) u_tap_sel (
      .clk_sys   (clk_sys),
      .rst_sys   (rst_sys),
      .own_req   (own_req),
      .granted   (granted),
      .released  (released),
      .not_ext   (not_ext),
      .eng_tck   (eng_tck),
      .eng_tms   (eng_tms),
      .eng_tdi   (eng_tdi),
      .eng_trst_n(eng_trst_n),
      .ext_tck   (ext_tck),
      .ext_tms   (ext_tms),
      .ext_tdi   (ext_tdi),
      .ext_trst_n(ext_trst_n),
      .ext_tdo   (ext_tdo),
      .ext_tdo_oe(ext_tdo_oe),
      .tgt_tck   (tgt_tck),
      .tgt_tms   (tgt_tms),
      .tgt_tdi   (tgt_tdi),
      .tgt_trst_n(tgt_trst_n),
      .tgt_tdo   (tgt_tdo),
      .tgt_tdo_oe(tgt_tdo_oe)
  );

  vox_lbist_rec #(
      .N_BIDIR(N_BIDIR)
  ) u_rec (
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
      .m_rec_valid(result_rec_valid),
      .m_rec_ready(result_rec_ready),
      .m_rec_data (result_rec_data)
  );

  // Input 0 highest: the result records, then the engine's errors, then the
  // config records; all three wait without loss.
  vox_evt_arb #(
      .N_IN(EVT_ARB_INPUTS)
  ) u_evt_arb (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid({cfg_rec_valid, eng_rec_valid, result_rec_valid}),
      .s_ready({cfg_rec_ready, eng_rec_ready, result_rec_ready}),
      .s_data ({cfg_rec_data, eng_rec_data, result_rec_data}),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (m_evt_data)
  );

  // pass is registered with done, from the final cause of the run.
  reg pass_reg;

  always @(posedge clk_sys) begin
    if (rst_sys || run_start) begin
      pass_reg <= 1'b0;
    end else if (run_end) begin
      pass_reg <= (cause == LB_CAUSE_NONE);
    end
  end

  assign lbist_done = done_level;
  assign lbist_pass = pass_reg;

endmodule
