// vox_xchk shared constants: widths and limits, record types and value
// layouts, config fields and the STATUS bits. Included inside module bodies,
// so every name is a localparam scoped to the including module.

// Common record and config formats (waived on their own).
`include "vox_defs.vh"

// Each includer uses only some of these names.
/* verilator lint_off UNUSEDPARAM */

// Limits set by the word formats: 16 config banks of 16 pins, an 8-bit pin
// index in the records and the SELFTEST word.
localparam integer XCHK_MAX_PINS = 256;
localparam integer XCHK_PIN_WIDTH = 8;
localparam integer XCHK_MAX_SKEW = 7;

// Discrepancy counter and its limits.
localparam integer XCHK_WEIGHT_WIDTH = 8;
localparam integer XCHK_LIMIT_WIDTH = 16;
localparam integer XCHK_COUNT_WIDTH = 16;
// Self-test sweep: its period field and the count of completed sweeps.
localparam integer XCHK_PERIOD_WIDTH = 16;
localparam integer XCHK_SWEEP_COUNT_WIDTH = 20;

// vox_xchk record types 1 to 4; 5 to 7 (COMMIT, CFG_ERROR, READBACK) are
// common.
localparam [3:0] EVT_MISMATCH = 4'h1;
localparam [3:0] EVT_FAULT = 4'h2;
localparam [3:0] EVT_SELFTEST_PASS = 4'h3;
localparam [3:0] EVT_SELFTEST_FAIL = 4'h4;
localparam [3:0] EVT_SWEEP = 4'h8;

// MISMATCH value bits: the lowest disagreeing pin.
localparam integer MISMATCH_O_DIFF_BIT = 0;
localparam integer MISMATCH_OE_DIFF_BIT = 1;
localparam integer MISMATCH_A_O_BIT = 2;
localparam integer MISMATCH_A_OE_BIT = 3;
localparam integer MISMATCH_B_O_BIT = 4;
localparam integer MISMATCH_B_OE_BIT = 5;
localparam integer MISMATCH_MORE_BIT = 6;
// The full pin index, in MISMATCH and SELFTEST values alike.
localparam integer RECORD_PIN_LSB = 8;
localparam integer RECORD_PIN_MSB = 15;

// FAULT tag bits: the causes of the latch.
localparam integer FAULT_CAUSE_LIMIT_BIT = 0;
localparam integer FAULT_CAUSE_SELFTEST_BIT = 1;

// SELFTEST_PASS / SELFTEST_FAIL value bits.
localparam integer SELFTEST_SEEN_O_BIT = 0;
localparam integer SELFTEST_SEEN_OE_BIT = 1;
localparam integer SELFTEST_SEEN_OTHER_BIT = 2;
localparam integer SELFTEST_SWEEP_BIT = 3;
// SWEEP tag bit: a sweep check failed since the previous completed sweep.
localparam integer SWEEP_FAILED_TAG_BIT = 0;

// Config fields (index[6:0] of a write or a READ).
localparam [7:0] CFG_SAFE_O_BASE = 8'h00;
localparam [7:0] CFG_SAFE_OE_BASE = 8'h10;
localparam [7:0] CFG_WEIGHT = 8'h20;
localparam [7:0] CFG_LIMIT = 8'h21;
localparam [7:0] CFG_SELFTEST_PERIOD = 8'h22;
// Read-only fields: READ only, a write is a bad index.
localparam [7:0] CFG_STATUS = 8'h30;
localparam [7:0] CFG_COMMIT_COUNT = 8'h31;
localparam [7:0] CFG_DISC_COUNT = 8'h32;
localparam [7:0] CFG_SWEEP_COUNT = 8'h33;
localparam integer CFG_BANK_WIDTH = 16;
localparam integer CFG_MAX_BANKS = 16;
// vox_xchk's command beside the common COMMIT and DISCARD.
localparam [7:0] CFG_SELFTEST = 8'h42;

// Code 3 in vox_xchk: a weight or limit of zero, or a self-test period
// below SELFTEST_MIN_PERIOD other than 0. Code 6: a COMMIT whose shadow
// limit is below its shadow weight.
localparam [19:0] CFG_ERR_BELOW_MIN = CFG_ERR_THRESHOLD_LOW;
localparam [19:0] CFG_ERR_LIMIT_BELOW_WEIGHT = 20'd6;
// Code 7: a SELFTEST while a self-test runs or cools down, or while the
// sweep is due.
localparam [19:0] CFG_ERR_SELFTEST_BUSY = 20'd7;
// Edges after a self-test's check edge during which no self-test starts, so
// that injected compares are at least SELFTEST_MIN_PERIOD edges apart; the
// smallest nonzero sweep period.
localparam integer SELFTEST_COOLDOWN = 4;
localparam integer SELFTEST_MIN_PERIOD = SELFTEST_COOLDOWN + 3;

// STATUS value bits.
localparam integer STATUS_FAULT_BIT = 0;
localparam integer STATUS_POISONED_BIT = 1;
localparam integer STATUS_CAUSE_LIMIT_BIT = 2;
localparam integer STATUS_CAUSE_SELFTEST_BIT = 3;
/* verilator lint_on UNUSEDPARAM */
