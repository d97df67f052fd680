// vox_jtag_master TCK unit: the half-period setting, the phase counter that
// divides clk_sys into TCK, the tck/tms/tdi/trst_n flops and the TAP-state
// tracker that follows the TMS sent.

module vox_jtag_master_tck (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire [15:0] cfg_half,
    input  wire        settings_load,
    // The next bit, from the command unit
    input  wire        bit_ready,
    input  wire        bit_tms,
    input  wire        bit_tdi,
    input  wire        bit_trst_n,
    // Period timing, to the command and TDO units
    output wire        period_start,
    output wire        tck_stopped,
    output wire        rise_now,
    output wire        high_end_now,
    // Pins and tracker
    output wire        tck,
    output wire        tms,
    output wire        tdi,
    output wire        trst_n,
    output wire [ 3:0] tap_state
);

  `include "vox_jtag_master_defs.vh"

  localparam [1:0] PHASE_STOP = 2'd0;
  localparam [1:0] PHASE_LOW = 2'd1;
  localparam [1:0] PHASE_HIGH = 2'd2;

  reg  [15:0] half_reg;
  reg  [ 1:0] phase_reg;
  reg  [ 1:0] phase_next;
  reg  [15:0] count_reg;
  reg  [15:0] count_next;
  // "This is the phase's last cycle", registered from count_reg == 2 so that
  // the 16-bit compare is a stage ahead of the period-start decision.
  reg         phase_last_reg;
  reg         phase_last_next;
  reg         tck_reg;
  reg         tck_next;
  reg         tms_reg;
  reg         tms_next;
  reg         tdi_reg;
  reg         tdi_next;
  reg         trst_n_reg;
  reg         trst_n_next;
  reg  [ 3:0] tap_state_reg;
  reg  [ 3:0] tap_state_next;
  wire [ 3:0] tap_after_rise;

  assign rise_now = (phase_reg == PHASE_LOW) && phase_last_reg;
  assign high_end_now = (phase_reg == PHASE_HIGH) && phase_last_reg;
  assign tck_stopped = (phase_reg == PHASE_STOP);
  assign period_start = bit_ready && (tck_stopped || high_end_now);

  vox_jtag_master_tap_next u_tracker_next (
      .state     (tap_state_reg),
      .tms       (tms_reg),
      .state_next(tap_after_rise)
  );

  // The setting holds while the engine is busy, so every period of a
  // stream has the same length.
  always @(posedge clk_sys) begin
    if (rst_sys || settings_load) begin
      half_reg <= (cfg_half < JM_MIN_HALF) ? JM_MIN_HALF : cfg_half;
    end
  end

  always @(*) begin
    phase_next      = phase_reg;
    count_next      = count_reg - 16'd1;
    phase_last_next = (count_reg == 16'd2);
    tck_next        = tck_reg;
    tms_next        = tms_reg;
    tdi_next        = tdi_reg;
    trst_n_next     = trst_n_reg;
    tap_state_next  = tap_state_reg;
    if (period_start) begin
      phase_next      = PHASE_LOW;
      count_next      = half_reg;
      phase_last_next = 1'b0;
      tck_next        = 1'b0;
      tms_next        = bit_tms;
      tdi_next        = bit_tdi;
      trst_n_next     = bit_trst_n;
      // trst_n resets the target at once, without a TCK edge.
      if (!bit_trst_n) begin
        tap_state_next = JM_TAP_RESET;
      end
    end else if (high_end_now) begin
      // TCK stops low; TMS and TDI hold, a TRST ends.
      phase_next      = PHASE_STOP;
      phase_last_next = 1'b0;
      tck_next        = 1'b0;
      trst_n_next     = 1'b1;
    end else if (rise_now) begin
      phase_next      = PHASE_HIGH;
      count_next      = half_reg;
      phase_last_next = 1'b0;
      tck_next        = 1'b1;
      tap_state_next  = trst_n_reg ? tap_after_rise : JM_TAP_RESET;
    end else if (tck_stopped) begin
      // Stopped: trst_n is high (it rises at the first edge after rst_sys).
      count_next      = count_reg;
      phase_last_next = 1'b0;
      trst_n_next     = 1'b1;
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      phase_reg      <= PHASE_STOP;
      count_reg      <= 16'd0;
      phase_last_reg <= 1'b0;
      tck_reg        <= 1'b0;
      tms_reg        <= 1'b1;
      tdi_reg        <= 1'b1;
      trst_n_reg     <= 1'b0;
      tap_state_reg  <= JM_TAP_RESET;
    end else begin
      phase_reg      <= phase_next;
      count_reg      <= count_next;
      phase_last_reg <= phase_last_next;
      tck_reg        <= tck_next;
      tms_reg        <= tms_next;
      tdi_reg        <= tdi_next;
      trst_n_reg     <= trst_n_next;
      tap_state_reg  <= tap_state_next;
    end
  end

  assign tck = tck_reg;
  assign tms = tms_reg;
  assign tdi = tdi_reg;
  assign trst_n = trst_n_reg;
  assign tap_state = tap_state_reg;

endmodule
