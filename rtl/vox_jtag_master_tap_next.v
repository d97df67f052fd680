// IEEE 1149.1 TAP next-state function (combinational): the engine's tracker
// and its plan state both move through this one table.

module vox_jtag_master_tap_next (
    input  wire [3:0] state,
    input  wire       tms,
    output reg  [3:0] state_next
);

  `include "vox_jtag_master_defs.vh"

  always @(*) begin
    case (state)
      JM_TAP_RESET:      state_next = tms ? JM_TAP_RESET : JM_TAP_RUN_IDLE;
      JM_TAP_RUN_IDLE:   state_next = tms ? JM_TAP_SELECT_DR : JM_TAP_RUN_IDLE;
      JM_TAP_SELECT_DR:  state_next = tms ? JM_TAP_SELECT_IR : JM_TAP_CAPTURE_DR;
      JM_TAP_CAPTURE_DR: state_next = tms ? JM_TAP_EXIT1_DR : JM_TAP_SHIFT_DR;
      JM_TAP_SHIFT_DR:   state_next = tms ? JM_TAP_EXIT1_DR : JM_TAP_SHIFT_DR;
      JM_TAP_EXIT1_DR:   state_next = tms ? JM_TAP_UPDATE_DR : JM_TAP_PAUSE_DR;
      JM_TAP_PAUSE_DR:   state_next = tms ? JM_TAP_EXIT2_DR : JM_TAP_PAUSE_DR;
      JM_TAP_EXIT2_DR:   state_next = tms ? JM_TAP_UPDATE_DR : JM_TAP_SHIFT_DR;
      JM_TAP_UPDATE_DR:  state_next = tms ? JM_TAP_SELECT_DR : JM_TAP_RUN_IDLE;
      JM_TAP_SELECT_IR:  state_next = tms ? JM_TAP_RESET : JM_TAP_CAPTURE_IR;
      JM_TAP_CAPTURE_IR: state_next = tms ? JM_TAP_EXIT1_IR : JM_TAP_SHIFT_IR;
      JM_TAP_SHIFT_IR:   state_next = tms ? JM_TAP_EXIT1_IR : JM_TAP_SHIFT_IR;
      JM_TAP_EXIT1_IR:   state_next = tms ? JM_TAP_UPDATE_IR : JM_TAP_PAUSE_IR;
      JM_TAP_PAUSE_IR:   state_next = tms ? JM_TAP_EXIT2_IR : JM_TAP_PAUSE_IR;
      JM_TAP_EXIT2_IR:   state_next = tms ? JM_TAP_UPDATE_IR : JM_TAP_SHIFT_IR;
      // The sixteenth code, Update-IR.
      default:           state_next = tms ? JM_TAP_SELECT_DR : JM_TAP_RUN_IDLE;
    endcase
  end

endmodule
