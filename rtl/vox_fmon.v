// vox_fmon: clk_sys frequency and loss-of-clock monitor against an
// independent reference clock. Top level: ports, parameters, elaboration-time
// parameter checks and unit instances only. See doc/vox_fmon.rst.

module vox_fmon #(
    parameter integer WINDOW = 250,
    parameter integer LOW_LIMIT = 3800,
    parameter integer HIGH_LIMIT = 4200,
    parameter integer RESP_TIMEOUT = 16,
    parameter integer SYS_PER_REF = 16,
    parameter integer SELFTEST_PERIOD = 0
) (
    // Reference clock and its synchronous reset
    input wire clk_ref,
    input wire rst_ref,
    // Monitored clock and its synchronous reset
    input wire clk_sys,
    input wire rst_sys,
    // Safety output (clk_ref flop) and its clk_sys copy
    output wire fault,
    output wire fault_sys,
    // Config word stream (clk_sys)
    input wire s_cfg_valid,
    output wire s_cfg_ready,
    input wire [31:0] s_cfg_data,
    // Event record stream (clk_sys)
    output wire m_evt_valid,
    input wire m_evt_ready,
    output wire [31:0] m_evt_data
);

  `include "vox_fmon_defs.vh"

  localparam integer RECORD_WIDTH = 32;
  localparam integer FIFO_ADDR_WIDTH = 2;
  localparam integer MAX_SYS_PER_REF = 65535;
  // The expected count of the reset set, and the largest window whose
  // expected count stays below the saturated count.
  localparam integer EXPECTED_COUNT = WINDOW * SYS_PER_REF;
  localparam integer WINDOW_LIMIT_BY_COUNT = (COUNT_MAX_INT - 1) / SYS_PER_REF;

  // Elaboration-time parameter checks. Verilog-2005 has no $error in a
  // generate block, so an illegal setting instances a module that does not
  // exist and whose name states the rule.
  generate
    if (RESP_TIMEOUT < MIN_RESP_TIMEOUT || RESP_TIMEOUT > MAX_RESP_TIMEOUT) begin : g_bad_timeout
      vox_fmon_param_error_resp_timeout_must_be_8_to_255 u_param_error ();
    end
    if (SYS_PER_REF < 1 || SYS_PER_REF > MAX_SYS_PER_REF) begin : g_bad_ratio
      vox_fmon_param_error_sys_per_ref_must_be_1_to_65535 u_param_error ();
    end
    if (WINDOW < RESP_TIMEOUT + WINDOW_MARGIN || WINDOW > (1 << WINDOW_WIDTH) - 1)
    begin : g_bad_window
      vox_fmon_param_error_window_must_be_resp_timeout_plus_8_to_65535 u_param_error ();
    end
    if (SYS_PER_REF >= 1 && WINDOW > WINDOW_LIMIT_BY_COUNT) begin : g_window_overflow
      vox_fmon_param_error_window_times_sys_per_ref_must_be_below_1048575 u_param_error ();
    end
    if (LOW_LIMIT < 1 || LOW_LIMIT >= HIGH_LIMIT || HIGH_LIMIT > COUNT_MAX_INT - 1)
    begin : g_bad_limits
      vox_fmon_param_error_limits_must_be_1_le_low_lt_high_le_1048574 u_param_error ();
    end
    if (SELFTEST_PERIOD < 0 || SELFTEST_PERIOD > (1 << PERIOD_WIDTH) - 1) begin : g_bad_period
      vox_fmon_param_error_selftest_period_must_be_0_to_65535 u_param_error ();
    end
    if (EXPECTED_COUNT <= LOW_LIMIT || EXPECTED_COUNT >= HIGH_LIMIT) begin : g_bad_expected
      vox_fmon_param_error_expected_count_must_lie_between_the_limits u_param_error ();
    end
  endgenerate

  // clk_ref-domain nets
  wire [WINDOW_INDEX_WIDTH-1:0] window_index;
  wire in_range;
  wire settings_stale;
  wire [SELFTEST_COUNT_WIDTH-1:0] selftest_count;
  wire count_ref_valid;
  wire count_ref_ready;
  wire [COUNT_WORD_WIDTH-1:0] count_ref_data;
  wire cmd_ref_valid;
  wire cmd_ref_ready;
  wire [CMD_WORD_WIDTH-1:0] cmd_ref_data;
  wire fifo_wr_valid;
  wire [RECORD_WIDTH-1:0] fifo_wr_data;
  wire fifo_wr_full;

  // clk_sys-domain nets
  wire count_sys_valid;
  wire count_sys_ready;
  wire [COUNT_WORD_WIDTH-1:0] count_sys_data;
  wire [COUNT_WIDTH-1:0] latest_count;
  wire latest_complete;
  wire cmd_sys_valid;
  wire cmd_sys_ready;
  wire [CMD_WORD_WIDTH-1:0] cmd_sys_data;
  wire fifo_rec_valid;
  wire fifo_rec_ready;
  wire [RECORD_WIDTH-1:0] fifo_rec_data;
  wire cfg_rec_valid;
  wire cfg_rec_ready;
  wire [RECORD_WIDTH-1:0] cfg_rec_data;

  vox_fmon_verdict #(
      .WINDOW         (WINDOW),
      .LOW_LIMIT      (LOW_LIMIT),
      .HIGH_LIMIT     (HIGH_LIMIT),
      .RESP_TIMEOUT   (RESP_TIMEOUT),
      .SYS_PER_REF    (SYS_PER_REF),
      .SELFTEST_PERIOD(SELFTEST_PERIOD)
  ) u_verdict (
      .clk_ref       (clk_ref),
      .rst_ref       (rst_ref),
      .s_count_valid (count_ref_valid),
      .s_count_ready (count_ref_ready),
      .s_count_data  (count_ref_data),
      .s_cmd_valid   (cmd_ref_valid),
      .s_cmd_ready   (cmd_ref_ready),
      .s_cmd_data    (cmd_ref_data),
      .wr_full       (fifo_wr_full),
      .window_index  (window_index),
      .fault         (fault),
      .in_range      (in_range),
      .settings_stale(settings_stale),
      .selftest_count(selftest_count),
      .m_wr_valid    (fifo_wr_valid),
      .m_wr_data     (fifo_wr_data)
  );

  vox_fmon_counter u_counter (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .window_index   (window_index),
      .m_count_valid  (count_sys_valid),
      .m_count_ready  (count_sys_ready),
      .m_count_data   (count_sys_data),
      .latest_count   (latest_count),
      .latest_complete(latest_complete)
  );

  vox_bundle_sync #(
      .WIDTH(COUNT_WORD_WIDTH)
  ) u_count_bundle (
      .src_clk    (clk_sys),
      .src_rst    (rst_sys),
      .s_valid    (count_sys_valid),
      .s_ready    (count_sys_ready),
      .s_data     (count_sys_data),
      // A word's fate is not needed by its source here (see the
      // specification, Bundle handshake).
      /* verilator lint_off PINCONNECTEMPTY */
      .s_delivered(),
      .s_dropped  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .dst_clk    (clk_ref),
      .dst_rst    (rst_ref),
      .m_valid    (count_ref_valid),
      .m_ready    (count_ref_ready),
      .m_data     (count_ref_data)
  );

  vox_fmon_cfg_ctrl #(
      .WINDOW         (WINDOW),
      .LOW_LIMIT      (LOW_LIMIT),
      .HIGH_LIMIT     (HIGH_LIMIT),
      .RESP_TIMEOUT   (RESP_TIMEOUT),
      .SYS_PER_REF    (SYS_PER_REF),
      .SELFTEST_PERIOD(SELFTEST_PERIOD)
  ) u_cfg_ctrl (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .s_cfg_valid    (s_cfg_valid),
      .s_cfg_ready    (s_cfg_ready),
      .s_cfg_data     (s_cfg_data),
      .m_cmd_valid    (cmd_sys_valid),
      .m_cmd_ready    (cmd_sys_ready),
      .m_cmd_data     (cmd_sys_data),
      .fault          (fault),
      .in_range       (in_range),
      .settings_stale (settings_stale),
      .selftest_count (selftest_count),
      .latest_count   (latest_count),
      .latest_complete(latest_complete),
      .fault_sys      (fault_sys),
      .m_rec_valid    (cfg_rec_valid),
      .m_rec_ready    (cfg_rec_ready),
      .m_rec_data     (cfg_rec_data)
  );

  vox_bundle_sync #(
      .WIDTH(CMD_WORD_WIDTH)
  ) u_cmd_bundle (
      .src_clk    (clk_sys),
      .src_rst    (rst_sys),
      .s_valid    (cmd_sys_valid),
      .s_ready    (cmd_sys_ready),
      .s_data     (cmd_sys_data),
      // A word's fate is not needed by its source here (see the
      // specification, Bundle handshake).
      /* verilator lint_off PINCONNECTEMPTY */
      .s_delivered(),
      .s_dropped  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .dst_clk    (clk_ref),
      .dst_rst    (rst_ref),
      .m_valid    (cmd_ref_valid),
      .m_ready    (cmd_ref_ready),
      .m_data     (cmd_ref_data)
  );

  // Both sides reset from rst_sys: the write side's reset is registered and
  // synchronized into clk_ref inside the FIFO, and nothing else uses it (the
  // FIFO reads full while it holds, so the verdict unit marks lost for what
  // it refuses). rst_ref leaves the records.
  vox_async_fifo #(
      .WIDTH     (RECORD_WIDTH),
      .ADDR_WIDTH(FIFO_ADDR_WIDTH)
  ) u_rec_fifo (
      .wr_clk    (clk_ref),
      .rd_clk    (clk_sys),
      .rd_rst    (rst_sys),
      // The write side's reset stays inside the FIFO: no clk_ref flop of
      // the block needs it.
      /* verilator lint_off PINCONNECTEMPTY */
      .wr_rst    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_wr_valid(fifo_wr_valid),
      .s_wr_data (fifo_wr_data),
      .wr_full   (fifo_wr_full),
      .m_rd_valid(fifo_rec_valid),
      .m_rd_ready(fifo_rec_ready),
      .m_rd_data (fifo_rec_data)
  );

  // Input 0 highest: the FIFO fills while clk_sys cannot drain it and can
  // only drop, while config records wait without loss.
  localparam integer EVT_ARB_INPUTS = 2;

  vox_evt_arb #(
      .N_IN(EVT_ARB_INPUTS)
  ) u_evt_arb (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .s_valid({cfg_rec_valid, fifo_rec_valid}),
      .s_ready({cfg_rec_ready, fifo_rec_ready}),
      .s_data ({cfg_rec_data, fifo_rec_data}),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (m_evt_data)
  );

endmodule
