// vox_xchk: two-out-of-two cross-checker for redundant output channels.
// Top level: ports, parameters, elaboration-time parameter checks and unit
// instances only. See doc/vox_xchk.rst for behaviour and cycle timing.

module vox_xchk #(
    parameter integer              N_PINS                = 16,
    parameter integer              SKEW                  = 0,
    parameter         [N_PINS-1:0] RESET_SAFE_O          = {N_PINS{1'b0}},
    parameter         [N_PINS-1:0] RESET_SAFE_OE         = {N_PINS{1'b0}},
    parameter integer              RESET_MISMATCH_WEIGHT = 4,
    parameter integer              RESET_FAULT_LIMIT     = 32,
    parameter integer              RESET_SELFTEST_PERIOD = 0
) (
    // System clock and synchronous reset
    input  wire              clk_sys,
    input  wire              rst_sys,
    // Redundant channels; B lags A by SKEW cycles
    input  wire [N_PINS-1:0] a_o,
    input  wire [N_PINS-1:0] a_oe,
    input  wire [N_PINS-1:0] b_o,
    input  wire [N_PINS-1:0] b_oe,
    // Checked outputs and the fault latch
    output wire [N_PINS-1:0] out_o,
    output wire [N_PINS-1:0] out_oe,
    output wire              fault,
    // Config word stream
    input  wire              s_cfg_valid,
    output wire              s_cfg_ready,
    input  wire [      31:0] s_cfg_data,
    // Event record stream
    output wire              m_evt_valid,
    input  wire              m_evt_ready,
    output wire [      31:0] m_evt_data
);

  `include "vox_xchk_defs.vh"

  localparam integer MAX_WEIGHT = (1 << XCHK_WEIGHT_WIDTH) - 1;
  localparam integer MAX_LIMIT = (1 << XCHK_LIMIT_WIDTH) - 1;
  localparam integer MAX_PERIOD = (1 << XCHK_PERIOD_WIDTH) - 1;

  // Elaboration-time parameter checks. Verilog-2005 has no $error in a
  // generate block, so an illegal setting instances a module that does not
  // exist and whose name states the rule.
  generate
    if (N_PINS < 1 || N_PINS > XCHK_MAX_PINS) begin : g_bad_n_pins
      vox_xchk_param_error_n_pins_must_be_1_to_256 u_param_error ();
    end
    if (SKEW < 0 || SKEW > XCHK_MAX_SKEW) begin : g_bad_skew
      vox_xchk_param_error_skew_must_be_0_to_7 u_param_error ();
    end
    if (RESET_MISMATCH_WEIGHT < 1 || RESET_MISMATCH_WEIGHT > MAX_WEIGHT) begin : g_bad_weight
      vox_xchk_param_error_reset_mismatch_weight_must_be_1_to_255 u_param_error ();
    end
    if (RESET_FAULT_LIMIT < 1 || RESET_FAULT_LIMIT > MAX_LIMIT) begin : g_bad_limit
      vox_xchk_param_error_reset_fault_limit_must_be_1_to_65535 u_param_error ();
    end
    if (RESET_FAULT_LIMIT < RESET_MISMATCH_WEIGHT) begin : g_limit_below_weight
      vox_xchk_param_error_reset_fault_limit_below_reset_mismatch_weight u_param_error ();
    end
    if (RESET_SELFTEST_PERIOD != 0 &&
        (RESET_SELFTEST_PERIOD < SELFTEST_MIN_PERIOD || RESET_SELFTEST_PERIOD > MAX_PERIOD))
    begin : g_bad_period
      vox_xchk_param_error_reset_selftest_period_must_be_0_or_7_to_65535 u_param_error ();
    end
  endgenerate

  wire [N_PINS-1:0] a_dly_o;
  wire [N_PINS-1:0] a_dly_oe;
  wire              a_valid;
  wire [N_PINS-1:0] inject_mask;
  wire [N_PINS-1:0] check_mask;
  wire [N_PINS-1:0] safe_o;
  wire [N_PINS-1:0] safe_oe;
  wire              force_safe;
  wire              mismatch_any;
  wire [N_PINS-1:0] diff_o;
  wire [N_PINS-1:0] diff_oe;
  wire [N_PINS-1:0] stage_b_o;
  wire [N_PINS-1:0] stage_b_oe;
  wire              selftest_fail;
  wire              selftest_start;
  wire              selftest_busy;
  wire [       7:0] selftest_pin;
  wire [      15:0] sweep_period;
  wire [      19:0] sweep_count;
  wire [       7:0] weight;
  wire [      15:0] limit;
  wire [      15:0] fault_level;
  wire [       1:0] fault_cause;
  wire [      15:0] disc_count;
  wire              bucket_rec_valid;
  wire              bucket_rec_ready;
  wire [      31:0] bucket_rec_data;
  wire              selftest_rec_valid;
  wire              selftest_rec_ready;
  wire [      31:0] selftest_rec_data;
  wire              cfg_rec_valid;
  wire              cfg_rec_ready;
  wire [      31:0] cfg_rec_data;

  vox_xchk_skew_line #(
      .N_PINS(N_PINS),
      .SKEW  (SKEW)
  ) u_skew_line (
      .clk_sys (clk_sys),
      .rst_sys (rst_sys),
      .a_o     (a_o),
      .a_oe    (a_oe),
      .a_dly_o (a_dly_o),
      .a_dly_oe(a_dly_oe),
      .a_valid (a_valid)
  );

  vox_xchk_compare #(
      .N_PINS       (N_PINS),
      .RESET_SAFE_O (RESET_SAFE_O),
      .RESET_SAFE_OE(RESET_SAFE_OE)
  ) u_compare (
      .clk_sys     (clk_sys),
      .rst_sys     (rst_sys),
      .a_dly_o     (a_dly_o),
      .a_dly_oe    (a_dly_oe),
      .a_valid     (a_valid),
      .b_o         (b_o),
      .b_oe        (b_oe),
      .inject_mask (inject_mask),
      .safe_o      (safe_o),
      .safe_oe     (safe_oe),
      .force_safe  (force_safe),
      .out_o       (out_o),
      .out_oe      (out_oe),
      .mismatch_any(mismatch_any),
      .diff_o      (diff_o),
      .diff_oe     (diff_oe),
      .stage_b_o   (stage_b_o),
      .stage_b_oe  (stage_b_oe)
  );

  vox_xchk_bucket #(
      .N_PINS(N_PINS)
  ) u_bucket (
      .clk_sys      (clk_sys),
      .rst_sys      (rst_sys),
      .mismatch_any (mismatch_any),
      .diff_o       (diff_o),
      .diff_oe      (diff_oe),
      .stage_b_o    (stage_b_o),
      .stage_b_oe   (stage_b_oe),
      .check_mask   (check_mask),
      .selftest_fail(selftest_fail),
      .weight       (weight),
      .limit        (limit),
      .fault_level  (fault_level),
      .force_safe   (force_safe),
      .fault        (fault),
      .fault_cause  (fault_cause),
      .disc_count   (disc_count),
      .m_rec_valid  (bucket_rec_valid),
      .m_rec_ready  (bucket_rec_ready),
      .m_rec_data   (bucket_rec_data)
  );

  vox_xchk_selftest #(
      .N_PINS(N_PINS)
  ) u_selftest (
      .clk_sys       (clk_sys),
      .rst_sys       (rst_sys),
      .selftest_start(selftest_start),
      .selftest_pin  (selftest_pin),
      .sweep_period  (sweep_period),
      .diff_o        (diff_o),
      .diff_oe       (diff_oe),
      .inject_mask   (inject_mask),
      .check_mask    (check_mask),
      .selftest_fail (selftest_fail),
      .selftest_busy (selftest_busy),
      .sweep_count   (sweep_count),
      .m_rec_valid   (selftest_rec_valid),
      .m_rec_ready   (selftest_rec_ready),
      .m_rec_data    (selftest_rec_data)
  );

  vox_xchk_cfg_ctrl #(
      .N_PINS               (N_PINS),
      .RESET_SAFE_O         (RESET_SAFE_O),
      .RESET_SAFE_OE        (RESET_SAFE_OE),
      .RESET_MISMATCH_WEIGHT(RESET_MISMATCH_WEIGHT),
      .RESET_FAULT_LIMIT    (RESET_FAULT_LIMIT),
      .RESET_SELFTEST_PERIOD(RESET_SELFTEST_PERIOD)
  ) u_cfg_ctrl (
      .clk_sys       (clk_sys),
      .rst_sys       (rst_sys),
      .s_cfg_valid   (s_cfg_valid),
      .s_cfg_ready   (s_cfg_ready),
      .s_cfg_data    (s_cfg_data),
      .fault         (fault),
      .force_safe    (force_safe),
      .fault_cause   (fault_cause),
      .disc_count    (disc_count),
      .sweep_count   (sweep_count),
      .safe_o        (safe_o),
      .safe_oe       (safe_oe),
      .weight        (weight),
      .limit         (limit),
      .fault_level   (fault_level),
      .sweep_period  (sweep_period),
      .selftest_start(selftest_start),
      .selftest_pin  (selftest_pin),
      .selftest_busy (selftest_busy),
      .m_rec_valid   (cfg_rec_valid),
      .m_rec_ready   (cfg_rec_ready),
      .m_rec_data    (cfg_rec_data)
  );

  // Input 0 highest: disagreement and fault records report the safety
  // outputs; config records last, as their source waits without loss while
  // the other two can only drop.
  localparam integer EVT_ARB_INPUTS = 3;

  vox_evt_arb #(
      .N_IN(EVT_ARB_INPUTS)
  ) u_evt_arb (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid({cfg_rec_valid, selftest_rec_valid, bucket_rec_valid}),
      .s_ready({cfg_rec_ready, selftest_rec_ready, bucket_rec_ready}),
      .s_data ({cfg_rec_data, selftest_rec_data, bucket_rec_data}),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (m_evt_data)
  );

endmodule
