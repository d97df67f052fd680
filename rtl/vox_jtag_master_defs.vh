// vox_jtag_master shared constants: command word fields and opcodes, the
// bits each opcode reserves, error codes and the 1149.1 state codes.
// Included inside module bodies, so every name is a localparam.

// Common record and config formats (waived on their own).
`include "vox_defs.vh"

// Each includer uses only some of these names.
/* verilator lint_off UNUSEDPARAM */

// Command word: [31:28] opcode.
localparam integer JM_OP_MSB = 31;
localparam integer JM_OP_LSB = 28;
localparam [3:0] JM_OP_TMS = 4'h1;
localparam [3:0] JM_OP_MOVE = 4'h2;
localparam [3:0] JM_OP_SHIFT = 4'h3;
localparam [3:0] JM_OP_RUNTEST = 4'h4;
localparam [3:0] JM_OP_TRST = 4'h5;
localparam [3:0] JM_OP_WAIT = 4'h6;

// Fields.
localparam integer JM_TDI_LEVEL_BIT = 24;
localparam integer JM_TMS_COUNT_MSB = 20;
localparam integer JM_TMS_COUNT_LSB = 16;
localparam integer JM_MAX_TMS_COUNT = 16;
localparam integer JM_SHIFT_EXIT_BIT = 16;
localparam integer JM_SHIFT_CAPTURE_BIT = 17;
localparam integer JM_LEN_MSB = 15;
localparam integer JM_LEN_WIDTH = 16;
localparam integer JM_TARGET_MSB = 3;
// A data word and a TDO word hold 32 bits; this is the position of the last.
localparam [4:0] JM_WORD_LAST_POS = 5'd31;

// Bits each opcode reserves; a reserved bit set is BAD_FIELD.
localparam [31:0] JM_RSVD_TMS = 32'h0EE0_0000;
localparam [31:0] JM_RSVD_MOVE = 32'h0EFF_FFF0;
localparam [31:0] JM_RSVD_SHIFT = 32'h0FFC_0000;
localparam [31:0] JM_RSVD_COUNT = 32'h0EFF_0000;
localparam [31:0] JM_RSVD_WAIT = 32'h0FFF_0000;

// Error codes, in the record's tag field.
localparam [6:0] JM_ERR_NONE = 7'd0;
localparam [6:0] JM_ERR_UNKNOWN_OP = 7'd1;
localparam [6:0] JM_ERR_ZERO_LENGTH = 7'd2;
localparam [6:0] JM_ERR_BAD_FIELD = 7'd3;

// TCK and TDO: the smallest half-period (50 MHz at 400 MHz) and the
// synchronizer depth that the round-trip rule counts.
localparam [15:0] JM_MIN_HALF = 16'd4;
localparam integer JM_TDO_SYNC_STAGES = 2;

// 1149.1 state codes, the same as vox_scan's.
localparam [3:0] JM_TAP_EXIT2_DR = 4'h0;
localparam [3:0] JM_TAP_EXIT1_DR = 4'h1;
localparam [3:0] JM_TAP_SHIFT_DR = 4'h2;
localparam [3:0] JM_TAP_PAUSE_DR = 4'h3;
localparam [3:0] JM_TAP_SELECT_IR = 4'h4;
localparam [3:0] JM_TAP_UPDATE_DR = 4'h5;
localparam [3:0] JM_TAP_CAPTURE_DR = 4'h6;
localparam [3:0] JM_TAP_SELECT_DR = 4'h7;
localparam [3:0] JM_TAP_EXIT2_IR = 4'h8;
localparam [3:0] JM_TAP_EXIT1_IR = 4'h9;
localparam [3:0] JM_TAP_SHIFT_IR = 4'hA;
localparam [3:0] JM_TAP_PAUSE_IR = 4'hB;
localparam [3:0] JM_TAP_RUN_IDLE = 4'hC;
localparam [3:0] JM_TAP_UPDATE_IR = 4'hD;
localparam [3:0] JM_TAP_CAPTURE_IR = 4'hE;
localparam [3:0] JM_TAP_RESET = 4'hF;
/* verilator lint_on UNUSEDPARAM */
