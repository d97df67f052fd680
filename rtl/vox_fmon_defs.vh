// vox_fmon shared constants: count and command bundle words, verdict states,
// record types, config fields and the block's own error codes. Included
// inside module bodies, so every name is a localparam of the includer.

// Common record and config formats (waived on their own).
`include "vox_defs.vh"

// Each includer uses only some of these names.
/* verilator lint_off UNUSEDPARAM */

// Count: 20 bits, saturating.
localparam integer COUNT_WIDTH = 20;
localparam [19:0] COUNT_MAX = 20'hF_FFFF;
localparam integer COUNT_MAX_INT = (1 << COUNT_WIDTH) - 1;
localparam integer WINDOW_WIDTH = 16;
localparam integer TIMEOUT_WIDTH = 8;
// The verdict FSM spends at most RESP_TIMEOUT + 2 cycles outside RUN after
// a boundary; the window must leave room for that.
localparam integer WINDOW_MARGIN = 8;
localparam integer MIN_RESP_TIMEOUT = 8;
localparam integer MAX_RESP_TIMEOUT = 255;

// Count bundle word (clk_sys -> clk_ref): count, 2-bit Gray window index,
// complete.
localparam integer WINDOW_INDEX_WIDTH = 2;
localparam integer COUNT_WORD_WIDTH = 23;
localparam integer COUNT_WORD_INDEX_LSB = 20;
localparam integer COUNT_WORD_COMPLETE_BIT = 22;

// Command bundle word (clk_sys -> clk_ref): the set and the command code.
localparam integer CMD_WORD_WIDTH = 74;
localparam integer CMD_LOW_LSB = 0;
localparam integer CMD_HIGH_LSB = 20;
localparam integer CMD_WINDOW_LSB = 40;
localparam integer CMD_CODE_LSB = 56;
localparam integer CMD_PERIOD_LSB = 58;

// Periodic self-test: SELFTEST_PERIOD in judged windows, and the Gray count
// of self-tests run that STATUS shows.
localparam integer PERIOD_WIDTH = 16;
localparam integer SELFTEST_COUNT_WIDTH = 8;
localparam [1:0] CMD_SETTINGS = 2'd0;
localparam [1:0] CMD_CLEAR = 2'd1;
localparam [1:0] CMD_SELFTEST = 2'd2;

// Verdict FSM states.
localparam [2:0] VERDICT_INIT = 3'd0;
localparam [2:0] VERDICT_RUN = 3'd1;
localparam [2:0] VERDICT_WAIT = 3'd2;
localparam [2:0] VERDICT_JUDGE = 3'd3;
localparam [2:0] VERDICT_SELFTEST = 3'd4;

// vox_fmon record types; 5 to 7 (COMMIT, CFG_ERROR, READBACK) are common.
localparam [3:0] EVT_LOW = 4'h1;
localparam [3:0] EVT_HIGH = 4'h2;
localparam [3:0] EVT_LOSS = 4'h3;
localparam [3:0] EVT_CLEAR = 4'h4;
localparam [3:0] EVT_SELFTEST = 4'h8;
localparam [3:0] EVT_RESTART = 4'h9;

// SELFTEST record tag bits.
localparam integer SELFTEST_FAIL_BIT = 0;
localparam integer SELFTEST_BELOW_BIT = 1;
localparam integer SELFTEST_ABOVE_BIT = 2;

// Config fields (index[5:0] of a write or a READ).
localparam [7:0] CFG_LOW_LIMIT = 8'h00;
localparam [7:0] CFG_HIGH_LIMIT = 8'h01;
localparam [7:0] CFG_WINDOW = 8'h02;
localparam [7:0] CFG_SELFTEST_PERIOD = 8'h03;
// Read-only fields: READ only, a write is a bad index.
localparam [7:0] CFG_STATUS = 8'h10;
localparam [7:0] CFG_LATEST_COUNT = 8'h11;
localparam [7:0] CFG_COMMIT_COUNT = 8'h12;
// vox_fmon commands, beside the common COMMIT and DISCARD.
localparam [7:0] CFG_CLEAR = 8'h42;
localparam [7:0] CFG_SELFTEST = 8'h43;

// vox_fmon error codes, beside the common 1 to 5.
localparam [19:0] CFG_ERR_LIMITS_CROSSED = 20'd6;
localparam [19:0] CFG_ERR_CLEAR_REFUSED = 20'd7;

// STATUS value bits.
localparam integer STATUS_FAULT_BIT = 0;
localparam integer STATUS_IN_RANGE_BIT = 1;
localparam integer STATUS_POISONED_BIT = 2;
localparam integer STATUS_BUSY_BIT = 3;
localparam integer STATUS_COMPLETE_BIT = 4;
localparam integer STATUS_STALE_BIT = 5;
localparam integer STATUS_SELFTEST_COUNT_LSB = 6;
/* verilator lint_on UNUSEDPARAM */
