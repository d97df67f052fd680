// vox_jtag_master: common JTAG master engine, driving a 1149.1 TAP from
// clk_sys. Top level: ports, the parameter check, the status gates and unit
// instances only. See doc/vox_jtag_master.rst for behaviour and cycle timing.

module vox_jtag_master #(
    parameter [3:0] ERR_EVT_TYPE = 4'h1
) (
    // System clock and synchronous reset
    input  wire        clk_sys,
    input  wire        rst_sys,
    // Run-time settings, taken while idle
    input  wire [15:0] cfg_half,
    input  wire [15:0] cfg_sample_dly,
    // Command and data words
    input  wire        s_cmd_valid,
    output wire        s_cmd_ready,
    input  wire [31:0] s_cmd_data,
    // TDO words
    output wire        m_tdo_valid,
    input  wire        m_tdo_ready,
    output wire [31:0] m_tdo_data,
    // Error records
    output wire        m_err_valid,
    input  wire        m_err_ready,
    output wire [31:0] m_err_data,
    input  wire        err_clear,
    // Status
    output wire [ 3:0] status_tap_state,
    output wire        status_idle,
    output wire        status_stalled,
    output wire        status_error,
    // TAP pins
    output wire        tck,
    output wire        tms,
    output wire        tdi,
    output wire        trst_n,
    input  wire        tdo
);

  `include "vox_jtag_master_defs.vh"

  // Elaboration-time parameter check. Verilog-2005 has no $error in a
  // generate block, so an illegal setting instances a module that does not
  // exist and whose name states the rule.
  generate
    if (ERR_EVT_TYPE == 4'h0 || ERR_EVT_TYPE == EVT_COMMIT || ERR_EVT_TYPE == EVT_CFG_ERROR ||
        ERR_EVT_TYPE == EVT_READBACK) begin : g_bad_err_evt_type
      vox_jtag_master_param_error_err_evt_type_must_not_be_0_or_5_to_7 u_param_error ();
    end
  endgenerate

  wire bit_ready;
  wire bit_tms;
  wire bit_tdi;
  wire bit_trst_n;
  wire bit_capture;
  wire bit_last;
  wire period_start;
  wire tck_stopped;
  wire rise_now;
  wire high_end_now;
  wire tdo_room;
  wire sample_pending;
  wire cmd_idle;
  wire cmd_run;
  wire settings_load;

  vox_jtag_master_cmd #(
      .ERR_EVT_TYPE(ERR_EVT_TYPE)
  ) u_cmd (
      .clk_sys     (clk_sys),
      .rst_sys     (rst_sys),
      .s_cmd_valid (s_cmd_valid),
      .s_cmd_ready (s_cmd_ready),
      .s_cmd_data  (s_cmd_data),
      .m_err_valid (m_err_valid),
      .m_err_ready (m_err_ready),
      .m_err_data  (m_err_data),
      .err_clear   (err_clear),
      .status_error(status_error),
      .bit_ready   (bit_ready),
      .bit_tms     (bit_tms),
      .bit_tdi     (bit_tdi),
      .bit_trst_n  (bit_trst_n),
      .bit_capture (bit_capture),
      .bit_last    (bit_last),
      .period_start(period_start),
      .tck_stopped (tck_stopped),
      .tdo_room    (tdo_room),
      .cmd_idle    (cmd_idle),
      .cmd_run     (cmd_run)
  );

  vox_jtag_master_tck u_tck (
      .clk_sys      (clk_sys),
      .rst_sys      (rst_sys),
      .cfg_half     (cfg_half),
      .settings_load(settings_load),
      .bit_ready    (bit_ready),
      .bit_tms      (bit_tms),
      .bit_tdi      (bit_tdi),
      .bit_trst_n   (bit_trst_n),
      .period_start (period_start),
      .tck_stopped  (tck_stopped),
      .rise_now     (rise_now),
      .high_end_now (high_end_now),
      .tck          (tck),
      .tms          (tms),
      .tdi          (tdi),
      .trst_n       (trst_n),
      .tap_state    (status_tap_state)
  );

  vox_jtag_master_tdo u_tdo (
      .clk_sys       (clk_sys),
      .rst_sys       (rst_sys),
      .cfg_sample_dly(cfg_sample_dly),
      .settings_load (settings_load),
      .tdo           (tdo),
      .period_start  (period_start),
      .rise_now      (rise_now),
      .high_end_now  (high_end_now),
      .bit_capture   (bit_capture),
      .bit_last      (bit_last),
      .m_tdo_valid   (m_tdo_valid),
      .m_tdo_ready   (m_tdo_ready),
      .m_tdo_data    (m_tdo_data),
      .tdo_room      (tdo_room),
      .sample_pending(sample_pending)
  );

  assign status_idle = cmd_idle && tck_stopped && !sample_pending;
  assign status_stalled = cmd_run && tck_stopped && !bit_ready;
  // The settings change only between streams.
  assign settings_load = status_idle;

endmodule
