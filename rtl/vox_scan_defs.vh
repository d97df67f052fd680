// vox_scan shared constants: TAP state codes, default opcodes, event record
// and config word formats. Included inside module bodies, so every name is a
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

// Event record: [31:28] type, [27] lost, [26:20] tag, [19:0] value.
localparam integer EVT_TYPE_MSB = 31;
localparam integer EVT_TYPE_LSB = 28;
localparam integer EVT_LOST_BIT = 27;
localparam integer EVT_TAG_MSB = 26;
localparam integer EVT_TAG_LSB = 20;
localparam integer EVT_VALUE_MSB = 19;
localparam integer EVT_VALUE_LSB = 0;

localparam [3:0] EVT_UPDATE_IR = 4'h1;
localparam [3:0] EVT_TAP_RESET = 4'h2;
localparam [3:0] EVT_TRIP = 4'h3;
localparam [3:0] EVT_RELEASE = 4'h4;
localparam [3:0] EVT_COMMIT = 4'h5;
localparam [3:0] EVT_CFG_ERROR = 4'h6;
localparam [3:0] EVT_READBACK = 4'h7;

// TAP_RESET causes.
localparam [19:0] RESET_CAUSE_TMS = 20'd1;
localparam [19:0] RESET_CAUSE_TRST = 20'd2;

// TRIP causes.
localparam [19:0] TRIP_CAUSE_STALL = 20'd1;
localparam [19:0] TRIP_CAUSE_SYSTEM_RESET = 20'd2;

// Config word: [31:24] index, [23:0] value. Index bit 7 set is a READ.
localparam integer CFG_INDEX_MSB = 31;
localparam integer CFG_INDEX_LSB = 24;
localparam integer CFG_VALUE_MSB = 23;
localparam integer CFG_VALUE_LSB = 0;
localparam integer CFG_READ_BIT = 7;

localparam [7:0] CFG_SAFE_O_BASE = 8'h00;
localparam [7:0] CFG_SAFE_OE_BASE = 8'h10;
localparam [7:0] CFG_THRESHOLD = 8'h20;
localparam [7:0] CFG_COMMIT = 8'h40;
localparam [7:0] CFG_DISCARD = 8'h41;
localparam integer CFG_BANK_WIDTH = 16;
localparam integer CFG_MAX_BANKS = 16;

// CFG_ERROR codes, in the value field.
localparam [19:0] CFG_ERR_BAD_INDEX = 20'd1;
localparam [19:0] CFG_ERR_BAD_VALUE = 20'd2;
localparam [19:0] CFG_ERR_THRESHOLD_LOW = 20'd3;
localparam [19:0] CFG_ERR_LOCKED = 20'd4;
localparam [19:0] CFG_ERR_POISONED = 20'd5;
/* verilator lint_on UNUSEDPARAM */
