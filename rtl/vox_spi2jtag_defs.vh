// vox_spi2jtag shared constants: FIFO geometry, frame opcodes and lengths,
// register addresses, error codes, record types and the CRC-8 constants.
// Included inside module bodies, so every name is a localparam.

// Common record and config formats (waived on their own).
`include "vox_defs.vh"

// Each includer uses only some of these names.
/* verilator lint_off UNUSEDPARAM */

// FIFOs: 32 words of 32 bits; pointers carry one more bit than the address.
localparam integer S2J_FIFO_DEPTH = 32;
localparam integer S2J_FIFO_ADDR_WIDTH = 5;
localparam integer S2J_PTR_WIDTH = 6;
localparam [5:0] S2J_FIFO_FULL_LEVEL = 6'd32;
localparam integer S2J_WORD_WIDTH = 32;

// Frame: bit count saturates at 8,191 (the longest legal frame is 8,184).
localparam integer S2J_BITS_WIDTH = 13;
localparam integer S2J_BYTE_INDEX_WIDTH = 10;
localparam integer S2J_SYNC_STAGES = 2;

// Opcode byte: [7] ACK, [6:0] opcode.
localparam integer S2J_ACK_BIT = 7;
localparam [6:0] S2J_OP_NOP = 7'h01;
localparam [6:0] S2J_OP_WRITE_CMD = 7'h02;
localparam [6:0] S2J_OP_READ_TDO = 7'h03;
localparam [6:0] S2J_OP_STATUS = 7'h04;
localparam [6:0] S2J_OP_WRITE_REG = 7'h05;
localparam [6:0] S2J_OP_READ_REG = 7'h06;

// Frame lengths in bytes of the operations with a fixed length; WRITE_CMD
// and READ_TDO are 3 + 4 n.
localparam [S2J_BYTE_INDEX_WIDTH:0] S2J_LEN_NOP = 11'd2;
localparam [S2J_BYTE_INDEX_WIDTH:0] S2J_LEN_STATUS = 11'd18;
localparam [S2J_BYTE_INDEX_WIDTH:0] S2J_LEN_REG = 11'd7;
localparam [S2J_BYTE_INDEX_WIDTH:0] S2J_LEN_WORDS_BASE = 11'd3;
// First payload byte of the operations with a count or an address.
localparam [S2J_BYTE_INDEX_WIDTH-1:0] S2J_PAYLOAD_FIRST = 10'd2;
localparam [S2J_BYTE_INDEX_WIDTH-1:0] S2J_REG_VALUE_LAST = 10'd5;
localparam [S2J_BYTE_INDEX_WIDTH-1:0] S2J_STATUS_LAST = 10'd16;

// Registers.
localparam [7:0] S2J_REG_TCK_HALF = 8'h00;
localparam [7:0] S2J_REG_TDO_SAMPLE_DLY = 8'h01;
localparam [7:0] S2J_REG_IRQ_MASK = 8'h02;
localparam [7:0] S2J_REG_FRAME_TIMEOUT = 8'h03;
localparam [7:0] S2J_REG_ERR_CLEAR = 8'h04;
localparam integer S2J_IRQ_CAUSES = 3;
// FRAME_TIMEOUT counts units of 256 clk_sys cycles.
localparam integer S2J_TIMEOUT_PRESCALE_WIDTH = 8;

// Error codes (link record tag) and flag / counter positions.
localparam [3:0] S2J_ERR_NONE = 4'd0;
localparam [3:0] S2J_ERR_EMPTY = 4'd1;
localparam [3:0] S2J_ERR_TIMEOUT = 4'd2;
localparam [3:0] S2J_ERR_BAD_OP = 4'd3;
localparam [3:0] S2J_ERR_LENGTH = 4'd4;
localparam [3:0] S2J_ERR_CRC = 4'd5;
localparam [3:0] S2J_ERR_CMD_FULL = 4'd6;
localparam [3:0] S2J_ERR_TDO_SHORT = 4'd7;
localparam [3:0] S2J_ERR_ENGINE = 4'd8;
localparam integer S2J_N_ERRORS = 8;
localparam integer S2J_ENGINE_FLAG = 7;
localparam [7:0] S2J_COUNT_MAX = 8'd255;

// Record types: the engine's records and the link's.
localparam [3:0] S2J_EVT_ENGINE = 4'h1;
localparam [3:0] S2J_EVT_LINK = 4'h2;
localparam integer S2J_REC_BITS_WIDTH = 12;

// CRC-8 (AUTOSAR CRC8H2F): polynomial, initial value, final XOR, and the
// register value after a frame and its own correct CRC byte.
localparam [7:0] S2J_CRC_POLY = 8'h2F;
localparam [7:0] S2J_CRC_INIT = 8'hFF;
localparam [7:0] S2J_CRC_XOROUT = 8'hFF;
localparam [7:0] S2J_CRC_RESIDUE = 8'h42;

/* verilator lint_on UNUSEDPARAM */
