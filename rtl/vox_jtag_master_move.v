// MOVE path table (combinational): the unique shortest TMS path from a TAP
// state to a stable target, as {length, TMS} with the first period in bit 0;
// the entries are the path table of doc/vox_jtag_master.rst. The path to
// Test-Logic-Reset is always five TMS = 1, which reaches it from any state.

module vox_jtag_master_move (
    input  wire [3:0] state,
    input  wire [3:0] target,
    output wire [2:0] path_len,
    output wire [6:0] path_tms
);

  `include "vox_jtag_master_defs.vh"

  localparam [9:0] PATH_TO_RESET = {3'd5, 7'b0011111};

  wire [7:0] state_target;
  reg  [9:0] path;

  assign state_target = {state, target};

  // Targets other than the five stable states below are Test-Logic-Reset:
  // the decoder refuses every other target code.
  always @(*) begin
    case (state_target)
      {JM_TAP_EXIT2_DR, JM_TAP_RUN_IDLE} : path = {3'd2, 7'b0000001};
      {JM_TAP_EXIT2_DR, JM_TAP_SHIFT_DR} : path = {3'd1, 7'b0000000};
      {JM_TAP_EXIT2_DR, JM_TAP_SHIFT_IR} : path = {3'd5, 7'b0000111};
      {JM_TAP_EXIT2_DR, JM_TAP_PAUSE_DR} : path = {3'd3, 7'b0000010};
      {JM_TAP_EXIT2_DR, JM_TAP_PAUSE_IR} : path = {3'd6, 7'b0010111};
      {JM_TAP_EXIT1_DR, JM_TAP_RUN_IDLE} : path = {3'd2, 7'b0000001};
      {JM_TAP_EXIT1_DR, JM_TAP_SHIFT_DR} : path = {3'd3, 7'b0000010};
      {JM_TAP_EXIT1_DR, JM_TAP_SHIFT_IR} : path = {3'd5, 7'b0000111};
      {JM_TAP_EXIT1_DR, JM_TAP_PAUSE_DR} : path = {3'd1, 7'b0000000};
      {JM_TAP_EXIT1_DR, JM_TAP_PAUSE_IR} : path = {3'd6, 7'b0010111};
      {JM_TAP_SHIFT_DR, JM_TAP_RUN_IDLE} : path = {3'd3, 7'b0000011};
      {JM_TAP_SHIFT_DR, JM_TAP_SHIFT_DR} : path = {3'd0, 7'b0000000};
      {JM_TAP_SHIFT_DR, JM_TAP_SHIFT_IR} : path = {3'd6, 7'b0001111};
      {JM_TAP_SHIFT_DR, JM_TAP_PAUSE_DR} : path = {3'd2, 7'b0000001};
      {JM_TAP_SHIFT_DR, JM_TAP_PAUSE_IR} : path = {3'd7, 7'b0101111};
      {JM_TAP_PAUSE_DR, JM_TAP_RUN_IDLE} : path = {3'd3, 7'b0000011};
      {JM_TAP_PAUSE_DR, JM_TAP_SHIFT_DR} : path = {3'd2, 7'b0000001};
      {JM_TAP_PAUSE_DR, JM_TAP_SHIFT_IR} : path = {3'd6, 7'b0001111};
      {JM_TAP_PAUSE_DR, JM_TAP_PAUSE_DR} : path = {3'd0, 7'b0000000};
      {JM_TAP_PAUSE_DR, JM_TAP_PAUSE_IR} : path = {3'd7, 7'b0101111};
      {JM_TAP_SELECT_IR, JM_TAP_RUN_IDLE} : path = {3'd2, 7'b0000001};
      {JM_TAP_SELECT_IR, JM_TAP_SHIFT_DR} : path = {3'd5, 7'b0000101};
      {JM_TAP_SELECT_IR, JM_TAP_SHIFT_IR} : path = {3'd2, 7'b0000000};
      {JM_TAP_SELECT_IR, JM_TAP_PAUSE_DR} : path = {3'd6, 7'b0010101};
      {JM_TAP_SELECT_IR, JM_TAP_PAUSE_IR} : path = {3'd3, 7'b0000010};
      {JM_TAP_UPDATE_DR, JM_TAP_RUN_IDLE} : path = {3'd1, 7'b0000000};
      {JM_TAP_UPDATE_DR, JM_TAP_SHIFT_DR} : path = {3'd3, 7'b0000001};
      {JM_TAP_UPDATE_DR, JM_TAP_SHIFT_IR} : path = {3'd4, 7'b0000011};
      {JM_TAP_UPDATE_DR, JM_TAP_PAUSE_DR} : path = {3'd4, 7'b0000101};
      {JM_TAP_UPDATE_DR, JM_TAP_PAUSE_IR} : path = {3'd5, 7'b0001011};
      {JM_TAP_CAPTURE_DR, JM_TAP_RUN_IDLE} : path = {3'd3, 7'b0000011};
      {JM_TAP_CAPTURE_DR, JM_TAP_SHIFT_DR} : path = {3'd1, 7'b0000000};
      {JM_TAP_CAPTURE_DR, JM_TAP_SHIFT_IR} : path = {3'd6, 7'b0001111};
      {JM_TAP_CAPTURE_DR, JM_TAP_PAUSE_DR} : path = {3'd2, 7'b0000001};
      {JM_TAP_CAPTURE_DR, JM_TAP_PAUSE_IR} : path = {3'd7, 7'b0101111};
      {JM_TAP_SELECT_DR, JM_TAP_RUN_IDLE} : path = {3'd3, 7'b0000011};
      {JM_TAP_SELECT_DR, JM_TAP_SHIFT_DR} : path = {3'd2, 7'b0000000};
      {JM_TAP_SELECT_DR, JM_TAP_SHIFT_IR} : path = {3'd3, 7'b0000001};
      {JM_TAP_SELECT_DR, JM_TAP_PAUSE_DR} : path = {3'd3, 7'b0000010};
      {JM_TAP_SELECT_DR, JM_TAP_PAUSE_IR} : path = {3'd4, 7'b0000101};
      {JM_TAP_EXIT2_IR, JM_TAP_RUN_IDLE} : path = {3'd2, 7'b0000001};
      {JM_TAP_EXIT2_IR, JM_TAP_SHIFT_DR} : path = {3'd4, 7'b0000011};
      {JM_TAP_EXIT2_IR, JM_TAP_SHIFT_IR} : path = {3'd1, 7'b0000000};
      {JM_TAP_EXIT2_IR, JM_TAP_PAUSE_DR} : path = {3'd5, 7'b0001011};
      {JM_TAP_EXIT2_IR, JM_TAP_PAUSE_IR} : path = {3'd3, 7'b0000010};
      {JM_TAP_EXIT1_IR, JM_TAP_RUN_IDLE} : path = {3'd2, 7'b0000001};
      {JM_TAP_EXIT1_IR, JM_TAP_SHIFT_DR} : path = {3'd4, 7'b0000011};
      {JM_TAP_EXIT1_IR, JM_TAP_SHIFT_IR} : path = {3'd3, 7'b0000010};
      {JM_TAP_EXIT1_IR, JM_TAP_PAUSE_DR} : path = {3'd5, 7'b0001011};
      {JM_TAP_EXIT1_IR, JM_TAP_PAUSE_IR} : path = {3'd1, 7'b0000000};
      {JM_TAP_SHIFT_IR, JM_TAP_RUN_IDLE} : path = {3'd3, 7'b0000011};
      {JM_TAP_SHIFT_IR, JM_TAP_SHIFT_DR} : path = {3'd5, 7'b0000111};
      {JM_TAP_SHIFT_IR, JM_TAP_SHIFT_IR} : path = {3'd0, 7'b0000000};
      {JM_TAP_SHIFT_IR, JM_TAP_PAUSE_DR} : path = {3'd6, 7'b0010111};
      {JM_TAP_SHIFT_IR, JM_TAP_PAUSE_IR} : path = {3'd2, 7'b0000001};
      {JM_TAP_PAUSE_IR, JM_TAP_RUN_IDLE} : path = {3'd3, 7'b0000011};
      {JM_TAP_PAUSE_IR, JM_TAP_SHIFT_DR} : path = {3'd5, 7'b0000111};
      {JM_TAP_PAUSE_IR, JM_TAP_SHIFT_IR} : path = {3'd2, 7'b0000001};
      {JM_TAP_PAUSE_IR, JM_TAP_PAUSE_DR} : path = {3'd6, 7'b0010111};
      {JM_TAP_PAUSE_IR, JM_TAP_PAUSE_IR} : path = {3'd0, 7'b0000000};
      {JM_TAP_RUN_IDLE, JM_TAP_RUN_IDLE} : path = {3'd0, 7'b0000000};
      {JM_TAP_RUN_IDLE, JM_TAP_SHIFT_DR} : path = {3'd3, 7'b0000001};
      {JM_TAP_RUN_IDLE, JM_TAP_SHIFT_IR} : path = {3'd4, 7'b0000011};
      {JM_TAP_RUN_IDLE, JM_TAP_PAUSE_DR} : path = {3'd4, 7'b0000101};
      {JM_TAP_RUN_IDLE, JM_TAP_PAUSE_IR} : path = {3'd5, 7'b0001011};
      {JM_TAP_UPDATE_IR, JM_TAP_RUN_IDLE} : path = {3'd1, 7'b0000000};
      {JM_TAP_UPDATE_IR, JM_TAP_SHIFT_DR} : path = {3'd3, 7'b0000001};
      {JM_TAP_UPDATE_IR, JM_TAP_SHIFT_IR} : path = {3'd4, 7'b0000011};
      {JM_TAP_UPDATE_IR, JM_TAP_PAUSE_DR} : path = {3'd4, 7'b0000101};
      {JM_TAP_UPDATE_IR, JM_TAP_PAUSE_IR} : path = {3'd5, 7'b0001011};
      {JM_TAP_CAPTURE_IR, JM_TAP_RUN_IDLE} : path = {3'd3, 7'b0000011};
      {JM_TAP_CAPTURE_IR, JM_TAP_SHIFT_DR} : path = {3'd5, 7'b0000111};
      {JM_TAP_CAPTURE_IR, JM_TAP_SHIFT_IR} : path = {3'd1, 7'b0000000};
      {JM_TAP_CAPTURE_IR, JM_TAP_PAUSE_DR} : path = {3'd6, 7'b0010111};
      {JM_TAP_CAPTURE_IR, JM_TAP_PAUSE_IR} : path = {3'd2, 7'b0000001};
      {JM_TAP_RESET, JM_TAP_RUN_IDLE} : path = {3'd1, 7'b0000000};
      {JM_TAP_RESET, JM_TAP_SHIFT_DR} : path = {3'd4, 7'b0000010};
      {JM_TAP_RESET, JM_TAP_SHIFT_IR} : path = {3'd5, 7'b0000110};
      {JM_TAP_RESET, JM_TAP_PAUSE_DR} : path = {3'd5, 7'b0001010};
      {JM_TAP_RESET, JM_TAP_PAUSE_IR} : path = {3'd6, 7'b0010110};
      default: path = PATH_TO_RESET;
    endcase
  end

  assign path_len = path[9:7];
  assign path_tms = path[6:0];

endmodule
