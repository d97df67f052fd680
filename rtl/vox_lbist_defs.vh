// vox_lbist shared constants: limits, record types and layouts, causes,
// kinds, config fields and commands, reject codes. Included inside module
// bodies (after vox_jtag_master_defs.vh, which brings vox_defs.vh).

// Each includer uses only some of these names.
/* verilator lint_off UNUSEDPARAM */

// Limits set by the word formats: 16 config banks of 16 pins, an 8-bit pin
// number in PIN_FAIL, a 10-bit pattern number, a 9-bit pin count.
localparam integer LB_MAX_PINS = 256;
localparam integer LB_MAX_IN = 256;
localparam integer LB_PIN_WIDTH = 8;
localparam integer LB_PAT_WIDTH = 10;
localparam integer LB_COUNT_WIDTH = 9;
localparam integer LB_BANK_WIDTH = 16;
localparam integer LB_MAX_BANKS = 16;
localparam integer LB_RUN_CYCLES_WIDTH = 20;
localparam [LB_PAT_WIDTH-1:0] LB_NO_FAIL_PAT = {LB_PAT_WIDTH{1'b1}};

// Settings widths and their minimums.
localparam integer LB_HALF_WIDTH = 16;
localparam integer LB_MIN_HALF = 4;
localparam integer LB_MIN_SAMPLE_DLY = 1;
localparam integer LB_PATSET_WIDTH = 2;
localparam integer LB_PATSET_COUNT_BIT = 0;
localparam integer LB_PATSET_WALK_BIT = 1;

// Record types 1 to 4; 5 to 7 are the common config records.
localparam [3:0] EVT_PIN_FAIL = 4'h1;
localparam [3:0] EVT_SUMMARY = 4'h2;
localparam [3:0] EVT_ENGINE_ERROR = 4'h3;
localparam [3:0] EVT_START = 4'h4;

// START record sources.
localparam [1:0] LB_SRC_AUTO = 2'd1;
localparam [1:0] LB_SRC_WORD = 2'd2;

// SUMMARY tag and value layout.
localparam integer SUMMARY_PASS_TAG_BIT = 4;
localparam integer SUMMARY_COUNT_LSB = 10;

// Causes (RESULT [3:0], SUMMARY tag [3:0]).
localparam [3:0] LB_CAUSE_NONE = 4'd0;
localparam [3:0] LB_CAUSE_CAPTURE_IR = 4'd1;
localparam [3:0] LB_CAUSE_IDCODE = 4'd2;
localparam [3:0] LB_CAUSE_BYPASS = 4'd3;
localparam [3:0] LB_CAUSE_PINS = 4'd4;
localparam [3:0] LB_CAUSE_GUARD = 4'd5;
localparam [3:0] LB_CAUSE_ABORT = 4'd6;

// Kinds seen, 2 bits per pin.
localparam [1:0] LB_KIND_PASS = 2'd0;
localparam [1:0] LB_KIND_STUCK0 = 2'd1;
localparam [1:0] LB_KIND_STUCK1 = 2'd2;
localparam [1:0] LB_KIND_DISAGREE = 2'd3;

// Chain integrity: the BYPASS scan's TDI byte and the TDO byte it returns
// (one-period delay behind a captured 0).
localparam integer LB_BYPASS_BITS = 8;
localparam [7:0] LB_BYPASS_TDI = 8'hA5;
localparam [7:0] LB_BYPASS_TDO = 8'h4A;
localparam integer LB_IDCODE_BITS = 32;

// Config fields (index[5:0]) and commands.
localparam [5:0] CFG_DRIVE_BASE = 6'h00;
localparam [5:0] CFG_HALF = 6'h10;
localparam [5:0] CFG_SAMPLE_DLY = 6'h11;
localparam [5:0] CFG_PATTERN_SET = 6'h12;
localparam [5:0] CFG_STATUS = 6'h18;
localparam [5:0] CFG_COMMIT_COUNT = 6'h19;
localparam [5:0] CFG_RESULT = 6'h1A;
localparam [5:0] CFG_FAIL_COUNT = 6'h1B;
localparam [5:0] CFG_RUN_CYCLES = 6'h1C;
localparam [5:0] CFG_IDCODE_LO = 6'h1D;
localparam [5:0] CFG_IDCODE_HI = 6'h1E;
localparam [5:0] CFG_IR_CAPTURE = 6'h1F;
localparam [5:0] CFG_KIND_BASE = 6'h20;
localparam [7:0] CFG_START = 8'h42;
localparam [7:0] CFG_ABORT = 8'h43;

// STATUS bits.
localparam integer STATUS_BUSY_BIT = 0;
localparam integer STATUS_DONE_BIT = 1;
localparam integer STATUS_PASS_BIT = 2;
localparam integer STATUS_OWNED_BIT = 3;
localparam integer STATUS_POISONED_BIT = 4;
localparam integer STATUS_SENDING_BIT = 5;

// Reject codes beside the common ones.
localparam [19:0] CFG_ERR_BELOW_MIN = CFG_ERR_THRESHOLD_LOW;
localparam [19:0] CFG_ERR_BUSY = 20'd6;
localparam [19:0] CFG_ERR_NOT_RUNNING = 20'd7;

// Engine record type for its error records.
localparam [3:0] LB_ENGINE_ERR_TYPE = EVT_ENGINE_ERROR;
/* verilator lint_on UNUSEDPARAM */
