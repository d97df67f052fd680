// vox_scan: IEEE 1149.1 TAP and boundary-scan register with a TCK stall guard.
// Top level: ports, parameters, elaboration-time parameter checks and unit
// instances only. See doc/spec.rst for behaviour, timing and crossings.

module vox_scan #(
    parameter integer N_BIDIR = 16,
    parameter integer N_IN = 4,
    parameter integer IR_LEN = 5,
    parameter [31:0] IDCODE = 32'h1B5C_A0C3,
    parameter [IR_LEN-1:0] IDCODE_OP = {{(IR_LEN - 1) {1'b0}}, 1'b1},
    parameter [IR_LEN-1:0] SAMPLE_OP = {{(IR_LEN - 2) {1'b0}}, 2'b10},
    parameter [IR_LEN-1:0] EXTEST_OP = {{(IR_LEN - 3) {1'b0}}, 3'b110},
    parameter integer STALL_CYCLES = 800000,
    parameter [N_BIDIR-1:0] RESET_SAFE_O = {N_BIDIR{1'b0}},
    parameter [N_BIDIR-1:0] RESET_SAFE_OE = {N_BIDIR{1'b0}}
) (
    // TAP
    input wire tck,
    // trst_n resets the TAP asynchronously, and the event source also samples
    // its level at tck rising edges (with tck running it has tms timing).
    /* verilator lint_off SYNCASYNCNET */
    input wire trst_n,
    /* verilator lint_on SYNCASYNCNET */
    input wire tms,
    input wire tdi,
    output wire tdo,
    output wire tdo_oe,
    // System clock and synchronous reset
    input wire clk_sys,
    input wire rst_sys,
    // Pins: bidirectional pins first, then input-only pins
    input wire [N_BIDIR-1:0] core_o,
    input wire [N_BIDIR-1:0] core_oe,
    output wire [N_BIDIR+N_IN-1:0] core_i,
    output wire [N_BIDIR-1:0] pad_o,
    output wire [N_BIDIR-1:0] pad_oe,
    input wire [N_BIDIR+N_IN-1:0] pad_i,
    // Config word stream (clk_sys)
    input wire s_cfg_valid,
    output wire s_cfg_ready,
    input wire [31:0] s_cfg_data,
    // Event record stream (clk_sys)
    output wire m_evt_valid,
    input wire m_evt_ready,
    output wire [31:0] m_evt_data,
    // Guard status (clk_sys level)
    output wire guard_tripped
);

  `include "vox_scan_defs.vh"

  localparam [IR_LEN-1:0] BYPASS_OP = {IR_LEN{1'b1}};
  // Limits set by the word formats: 16 config banks of 16 pins, an IR that
  // fits the 20-bit record value, a threshold that fits the stall counter.
  localparam integer MAX_N_BIDIR = CFG_MAX_BANKS * CFG_BANK_WIDTH;
  localparam integer MIN_IR_LEN = 3;
  localparam integer MAX_IR_LEN = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer MAX_STALL_CYCLES = (1 << STALL_COUNT_WIDTH) - 1;
  // Record streams into evt_arb: guard, event FIFO, config.
  localparam integer EVT_ARB_INPUTS = 3;

  // Elaboration-time parameter checks. Verilog-2005 has no $error in a
  // generate block, so an illegal setting instances a module that does not
  // exist and whose name states the rule.
  generate
    if (IDCODE[0] != 1'b1) begin : g_bad_idcode
      vox_scan_param_error_idcode_bit0_must_be_1 u_param_error ();
    end
    if (N_BIDIR < 1 || N_BIDIR > MAX_N_BIDIR) begin : g_bad_n_bidir
      vox_scan_param_error_n_bidir_must_be_1_to_256 u_param_error ();
    end
    if (N_IN < 0) begin : g_bad_n_in
      vox_scan_param_error_n_in_must_not_be_negative u_param_error ();
    end
    if (IR_LEN < MIN_IR_LEN || IR_LEN > MAX_IR_LEN) begin : g_bad_ir_len
      vox_scan_param_error_ir_len_must_be_3_to_20 u_param_error ();
    end
    if (STALL_CYCLES < STALL_MIN_THRESHOLD || STALL_CYCLES > MAX_STALL_CYCLES) begin : g_bad_stall
      vox_scan_param_error_stall_cycles_must_be_64_to_1048575 u_param_error ();
    end
    if (IDCODE_OP == SAMPLE_OP || IDCODE_OP == EXTEST_OP || SAMPLE_OP == EXTEST_OP)
    begin : g_opcode_clash
      vox_scan_param_error_opcodes_must_be_distinct u_param_error ();
    end
    if (IDCODE_OP == BYPASS_OP || SAMPLE_OP == BYPASS_OP || EXTEST_OP == BYPASS_OP)
    begin : g_opcode_bypass
      vox_scan_param_error_opcode_must_not_be_all_ones u_param_error ();
    end
    if (EXTEST_OP == {IR_LEN{1'b0}}) begin : g_extest_zero
      vox_scan_param_error_extest_op_must_not_be_all_zeros u_param_error ();
    end
  endgenerate

  // TCK-domain nets
  wire [3:0] tap_state;
  wire tap_tlr;
  wire tap_tlr_next;
  wire tck_activity;
  wire capture_dr;
  wire shift_dr;
  wire update_dr;
  wire capture_ir;
  wire shift_ir;
  wire update_ir;
  wire [IR_LEN-1:0] ir_value;
  wire ir_so;
  wire instr_bypass;
  wire instr_idcode;
  wire instr_sample;
  wire instr_extest;
  wire bypass_so;
  wire idcode_so;
  wire bsr_so;
  wire [N_BIDIR-1:0] upd_o;
  wire [N_BIDIR-1:0] upd_oe;
  wire evt_wr_rst;
  wire evt_wr_valid;
  wire [EVT_TCK_WORD_WIDTH-1:0] evt_wr_data;
  wire evt_wr_full;

  // clk_sys-domain nets
  wire guard_override;
  wire cfg_lock;
  wire [1:0] guard_state;
  wire guard_owned;
  wire [STALL_COUNT_WIDTH-1:0] stall_count;
  wire [N_BIDIR-1:0] safe_o;
  wire [N_BIDIR-1:0] safe_oe;
  wire [STALL_COUNT_WIDTH-1:0] stall_threshold;
  wire guard_rec_valid;
  wire guard_rec_ready;
  wire [31:0] guard_rec_data;
  wire fifo_rec_valid;
  wire fifo_rec_ready;
  wire [31:0] fifo_rec_data;
  wire cfg_rec_valid;
  wire cfg_rec_ready;
  wire [31:0] cfg_rec_data;

  vox_scan_tap_ctrl u_tap_ctrl (
      .tck         (tck),
      .trst_n      (trst_n),
      .tms         (tms),
      .state       (tap_state),
      .tlr         (tap_tlr),
      .tlr_next    (tap_tlr_next),
      .capture_dr  (capture_dr),
      .shift_dr    (shift_dr),
      .update_dr   (update_dr),
      .capture_ir  (capture_ir),
      .shift_ir    (shift_ir),
      .update_ir   (update_ir),
      .tck_activity(tck_activity)
  );

  vox_scan_ir #(
      .IR_LEN   (IR_LEN),
      .IDCODE_OP(IDCODE_OP),
      .SAMPLE_OP(SAMPLE_OP),
      .EXTEST_OP(EXTEST_OP)
  ) u_ir (
      .tck          (tck),
      .trst_n       (trst_n),
      .tdi          (tdi),
      .tlr          (tap_tlr),
      .capture_ir   (capture_ir),
      .shift_ir     (shift_ir),
      .update_ir    (update_ir),
      .guard_tripped(guard_tripped),
      .ir_so        (ir_so),
      .ir_value     (ir_value),
      .instr_bypass (instr_bypass),
      .instr_idcode (instr_idcode),
      .instr_sample (instr_sample),
      .instr_extest (instr_extest)
  );

  vox_scan_dr_regs #(
      .IDCODE(IDCODE)
  ) u_dr_regs (
      .tck         (tck),
      .trst_n      (trst_n),
      .tdi         (tdi),
      .capture_dr  (capture_dr),
      .shift_dr    (shift_dr),
      .instr_bypass(instr_bypass),
      .instr_idcode(instr_idcode),
      .bypass_so   (bypass_so),
      .idcode_so   (idcode_so)
  );

  vox_scan_bsr #(
      .N_BIDIR(N_BIDIR),
      .N_IN   (N_IN)
  ) u_bsr (
      .tck         (tck),
      .trst_n      (trst_n),
      .tdi         (tdi),
      .tlr         (tap_tlr),
      .capture_dr  (capture_dr),
      .shift_dr    (shift_dr),
      .update_dr   (update_dr),
      .instr_sample(instr_sample),
      .instr_extest(instr_extest),
      .core_o      (core_o),
      .core_oe     (core_oe),
      .pad_i       (pad_i),
      .bsr_so      (bsr_so),
      .upd_o       (upd_o),
      .upd_oe      (upd_oe)
  );

  vox_scan_tdo u_tdo (
      .tck           (tck),
      .trst_n        (trst_n),
      .shift_ir      (shift_ir),
      .shift_dr      (shift_dr),
      .instr_idcode  (instr_idcode),
      .instr_sample  (instr_sample),
      .instr_extest  (instr_extest),
      .ir_so         (ir_so),
      .bypass_so     (bypass_so),
      .idcode_so     (idcode_so),
      .bsr_so        (bsr_so),
      .guard_override(guard_override),
      .tdo           (tdo),
      .tdo_oe        (tdo_oe)
  );

  vox_scan_pad_mux #(
      .N_BIDIR(N_BIDIR),
      .N_IN   (N_IN)
  ) u_pad_mux (
      .instr_extest  (instr_extest),
      .tap_tlr       (tap_tlr),
      .guard_override(guard_override),
      .core_o        (core_o),
      .core_oe       (core_oe),
      .upd_o         (upd_o),
      .upd_oe        (upd_oe),
      .safe_o        (safe_o),
      .safe_oe       (safe_oe),
      .pad_i         (pad_i),
      .pad_o         (pad_o),
      .pad_oe        (pad_oe),
      .core_i        (core_i)
  );

  vox_scan_stall_guard u_stall_guard (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .tck_activity   (tck_activity),
      .instr_extest   (instr_extest),
      .tap_tlr        (tap_tlr),
      .stall_threshold(stall_threshold),
      .guard_override (guard_override),
      .guard_tripped  (guard_tripped),
      .cfg_lock       (cfg_lock),
      .guard_state    (guard_state),
      .guard_owned    (guard_owned),
      .stall_count    (stall_count),
      .m_rec_valid    (guard_rec_valid),
      .m_rec_ready    (guard_rec_ready),
      .m_rec_data     (guard_rec_data)
  );

  vox_scan_cfg_ctrl #(
      .N_BIDIR      (N_BIDIR),
      .STALL_CYCLES (STALL_CYCLES),
      .RESET_SAFE_O (RESET_SAFE_O),
      .RESET_SAFE_OE(RESET_SAFE_OE)
  ) u_cfg_ctrl (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .s_cfg_valid    (s_cfg_valid),
      .s_cfg_ready    (s_cfg_ready),
      .s_cfg_data     (s_cfg_data),
      .cfg_lock       (cfg_lock),
      .guard_state    (guard_state),
      .guard_owned    (guard_owned),
      .stall_count    (stall_count),
      .safe_o         (safe_o),
      .safe_oe        (safe_oe),
      .stall_threshold(stall_threshold),
      .m_rec_valid    (cfg_rec_valid),
      .m_rec_ready    (cfg_rec_ready),
      .m_rec_data     (cfg_rec_data)
  );

  vox_scan_evt_src #(
      .IR_LEN(IR_LEN)
  ) u_evt_src (
      .tck         (tck),
      .trst_n      (trst_n),
      .wr_rst      (evt_wr_rst),
      .tap_state   (tap_state),
      .tap_tlr     (tap_tlr),
      .tap_tlr_next(tap_tlr_next),
      .ir_value    (ir_value),
      .m_wr_valid  (evt_wr_valid),
      .m_wr_data   (evt_wr_data),
      .wr_full     (evt_wr_full)
  );

  vox_scan_evt_fifo u_evt_fifo (
      .tck       (tck),
      .clk_sys   (clk_sys),
      .rst_sys   (rst_sys),
      .wr_rst    (evt_wr_rst),
      .s_wr_valid(evt_wr_valid),
      .s_wr_data (evt_wr_data),
      .wr_full   (evt_wr_full),
      .m_rd_valid(fifo_rec_valid),
      .m_rd_ready(fifo_rec_ready),
      .m_rd_data (fifo_rec_data)
  );

  // Input 0 highest: guard records report trips of the safety outputs;
  // config records last, as their source waits without loss while the FIFO
  // can only drop.
  vox_evt_arb #(
      .N_IN(EVT_ARB_INPUTS)
  ) u_evt_arb (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid({cfg_rec_valid, fifo_rec_valid, guard_rec_valid}),
      .s_ready({cfg_rec_ready, fifo_rec_ready, guard_rec_ready}),
      .s_data ({cfg_rec_data, fifo_rec_data, guard_rec_data}),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (m_evt_data)
  );

endmodule
