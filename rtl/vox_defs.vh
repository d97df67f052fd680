// Formats shared by every vox block: event records and config words, the
// config commands and the reject codes. Included inside module bodies (by
// each block's own constants file), so every name is a localparam.

// Each includer uses only some of these names.
/* verilator lint_off UNUSEDPARAM */
// Event record: [31:28] type, [27] lost, [26:20] tag, [19:0] value.
localparam integer EVT_TYPE_MSB = 31;
localparam integer EVT_TYPE_LSB = 28;
localparam integer EVT_LOST_BIT = 27;
localparam integer EVT_TAG_MSB = 26;
localparam integer EVT_TAG_LSB = 20;
localparam integer EVT_VALUE_MSB = 19;
localparam integer EVT_VALUE_LSB = 0;

// Record types 5 to 7 mean the same in every block.
localparam [3:0] EVT_COMMIT = 4'h5;
localparam [3:0] EVT_CFG_ERROR = 4'h6;
localparam [3:0] EVT_READBACK = 4'h7;

// Config word: [31:24] index, [23:0] value. Index bit 7 set is a READ.
localparam integer CFG_INDEX_MSB = 31;
localparam integer CFG_INDEX_LSB = 24;
localparam integer CFG_VALUE_MSB = 23;
localparam integer CFG_VALUE_LSB = 0;
localparam integer CFG_READ_BIT = 7;
// In a READ index, bit 6 selects the shadow set instead of the active set.
localparam integer CFG_SHADOW_BIT = 6;

// Commands.
localparam [7:0] CFG_COMMIT = 8'h40;
localparam [7:0] CFG_DISCARD = 8'h41;

// CFG_ERROR codes, in the value field.
localparam [19:0] CFG_ERR_BAD_INDEX = 20'd1;
localparam [19:0] CFG_ERR_BAD_VALUE = 20'd2;
// Code 3: a value below the field's minimum (vox_scan: threshold below 64).
localparam [19:0] CFG_ERR_THRESHOLD_LOW = 20'd3;
localparam [19:0] CFG_ERR_LOCKED = 20'd4;
localparam [19:0] CFG_ERR_POISONED = 20'd5;
/* verilator lint_on UNUSEDPARAM */
