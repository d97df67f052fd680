// vox_scan shared constants: TAP state codes, guard states, record types and
// causes, the event FIFO word and the config fields. Included inside module bodies, so every name is a
// localparam scoped to the including module.

// Each includer uses only some of these names.
/* verilator lint_off UNUSEDPARAM */

// TAP controller state codes: the customary 4-bit encoding of the IEEE 1149.1
// controller states.
localparam [3:0] TAP_EXIT2_DR = 4'h0;
localparam [3:0] TAP_EXIT1_DR = 4'h1;
localparam [3:0] TAP_SHIFT_DR = 4'h2;
localparam [3:0] TAP_PAUSE_DR = 4'h3;
localparam [3:0] TAP_SELECT_IR = 4'h4;
localparam [3:0] TAP_UPDATE_DR = 4'h5;
localparam [3:0] TAP_CAPTURE_DR = 4'h6;
localparam [3:0] TAP_SELECT_DR = 4'h7;
localparam [3:0] TAP_EXIT2_IR = 4'h8;
localparam [3:0] TAP_EXIT1_IR = 4'h9;
localparam [3:0] TAP_SHIFT_IR = 4'hA;
localparam [3:0] TAP_PAUSE_IR = 4'hB;
localparam [3:0] TAP_RUN_IDLE = 4'hC;
localparam [3:0] TAP_UPDATE_IR = 4'hD;
localparam [3:0] TAP_CAPTURE_IR = 4'hE;
localparam [3:0] TAP_RESET = 4'hF;

// Capture-IR pattern: 01 in bits [1:0]; bit 2 carries the guard-tripped status.
localparam integer CAPTURE_IR_STATUS_BIT = 2;

// Common record and config formats (waived on their own).
/* verilator lint_on UNUSEDPARAM */
`include "vox_defs.vh"
/* verilator lint_off UNUSEDPARAM */

// Stall guard.
localparam integer STALL_COUNT_WIDTH = 20;
localparam [19:0] STALL_MIN_THRESHOLD = 20'd64;
// The stall counter restarts at this value on an activity pulse, so that the
// synchronizer and the pipeline stages behind it fit inside threshold + 4.
localparam [19:0] STALL_RELOAD_VALUE = 20'd3;

localparam [1:0] GUARD_INIT = 2'd0;
localparam [1:0] GUARD_IDLE = 2'd1;
localparam [1:0] GUARD_ARMED = 2'd2;
localparam [1:0] GUARD_TRIPPED = 2'd3;

// vox_scan record types 1 to 4; 5 to 7 (COMMIT, CFG_ERROR, READBACK) are
// common.
localparam [3:0] EVT_UPDATE_IR = 4'h1;
localparam [3:0] EVT_TAP_RESET = 4'h2;
localparam [3:0] EVT_TRIP = 4'h3;
localparam [3:0] EVT_RELEASE = 4'h4;

// TAP_RESET causes.
localparam [19:0] RESET_CAUSE_TMS = 20'd1;
localparam [19:0] RESET_CAUSE_TRST = 20'd2;

// TRIP causes.
localparam [19:0] TRIP_CAUSE_STALL = 20'd1;
localparam [19:0] TRIP_CAUSE_SYSTEM_RESET = 20'd2;

// Event FIFO word, built in the TCK domain: only the TCK-side fields cross;
// evt_fifo builds the record on the clk_sys side, so a corrupted write can
// only ever read as UPDATE_IR or TAP_RESET.
localparam integer EVT_TCK_WORD_WIDTH = 22;
localparam integer EVT_TCK_KIND_BIT = 21;
localparam integer EVT_TCK_LOST_BIT = 20;
localparam [0:0] EVT_TCK_KIND_UPDATE_IR = 1'b0;
localparam [0:0] EVT_TCK_KIND_TAP_RESET = 1'b1;

// Config fields (index[6:0] of a write or a READ).
localparam [7:0] CFG_SAFE_O_BASE = 8'h00;
localparam [7:0] CFG_SAFE_OE_BASE = 8'h10;
localparam [7:0] CFG_THRESHOLD = 8'h20;
// Read-only fields: READ only, a write is a bad index.
localparam [7:0] CFG_STATUS = 8'h30;
localparam [7:0] CFG_COMMIT_COUNT = 8'h31;
localparam [7:0] CFG_STALL_COUNT = 8'h32;
localparam integer CFG_BANK_WIDTH = 16;
localparam integer CFG_MAX_BANKS = 16;

// STATUS value bits.
localparam integer STATUS_GUARD_STATE_LSB = 0;
localparam integer STATUS_GUARD_STATE_MSB = 1;
localparam integer STATUS_CFG_LOCK_BIT = 2;
localparam integer STATUS_POISONED_BIT = 3;
localparam integer STATUS_OWNED_BIT = 4;
/* verilator lint_on UNUSEDPARAM */
