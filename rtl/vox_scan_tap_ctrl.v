// IEEE 1149.1 TAP controller: the 16-state machine on the tck rising edge,
// registered Test-Logic-Reset level, state decodes and the TCK activity toggle.

module vox_scan_tap_ctrl (
    input  wire       tck,
    input  wire       trst_n,
    input  wire       tms,
    output wire [3:0] state,
    output wire       tlr,
    output wire       tlr_next,
    output wire       capture_dr,
    output wire       shift_dr,
    output wire       update_dr,
    output wire       capture_ir,
    output wire       shift_ir,
    output wire       update_ir,
    output wire       tck_activity
);

  `include "vox_scan_defs.vh"

  reg [3:0] state_reg;
  reg [3:0] state_next;
  // Registered copy of "state is Test-Logic-Reset": it crosses into clk_sys,
  // where a decode of four changing state bits could glitch into the
  // synchronizer.
  reg       tlr_reg;
  reg       tck_activity_reg;

  always @(*) begin
    case (state_reg)
      TAP_RESET:      state_next = tms ? TAP_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:   state_next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:  state_next = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_next = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_next = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_next = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:  state_next = tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_next = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_next = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_next = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_next = tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      default:        state_next = TAP_RESET;
    endcase
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_reg        <= TAP_RESET;
      tlr_reg          <= 1'b1;
      tck_activity_reg <= 1'b0;
    end else begin
      state_reg        <= state_next;
      tlr_reg          <= (state_next == TAP_RESET);
      tck_activity_reg <= ~tck_activity_reg;
    end
  end

  assign state        = state_reg;
  assign tlr          = tlr_reg;
  // Test-Logic-Reset after this rising edge, if trst_n stays high: evt_src
  // keeps it to tell a trst_n entry from a TAP that was already in reset.
  assign tlr_next     = (state_next == TAP_RESET);
  assign capture_dr   = (state_reg == TAP_CAPTURE_DR);
  assign shift_dr     = (state_reg == TAP_SHIFT_DR);
  assign update_dr    = (state_reg == TAP_UPDATE_DR);
  assign capture_ir   = (state_reg == TAP_CAPTURE_IR);
  assign shift_ir     = (state_reg == TAP_SHIFT_IR);
  assign update_ir    = (state_reg == TAP_UPDATE_IR);
  assign tck_activity = tck_activity_reg;

endmodule
