// vox_lbist pattern generator: the value of every bidirectional pin in a
// pattern number, for the active pattern sets (counting sequence and its
// complement, then walking one and walking zero). Combinational.

module vox_lbist_pattern #(
    parameter integer N_BIDIR = 16
) (
    input  wire [        1:0] pattern_set,
    input  wire [        9:0] number,
    output wire [N_BIDIR-1:0] pattern
);

  `include "vox_jtag_master_defs.vh"
  `include "vox_lbist_defs.vh"

  // Code bits: each pin p counts as p + 1, never all 0 nor all 1.
  localparam integer CODE_BITS = $clog2(N_BIDIR + 2);
  localparam integer COUNT_SET = 2 * CODE_BITS;
  localparam [LB_PAT_WIDTH-1:0] CODE_PATTERNS = CODE_BITS[LB_PAT_WIDTH-1:0];
  localparam [LB_PAT_WIDTH-1:0] COUNT_PATTERNS = COUNT_SET[LB_PAT_WIDTH-1:0];
  localparam [LB_PAT_WIDTH-1:0] WALK_HALF = N_BIDIR[LB_PAT_WIDTH-1:0];

  wire has_count = pattern_set[LB_PATSET_COUNT_BIT];
  wire in_count = has_count && (number < COUNT_PATTERNS);
  wire count_complement = (number >= CODE_PATTERNS);
  wire [LB_PAT_WIDTH-1:0] code_bit = count_complement ? number - CODE_PATTERNS : number;
  // One-hot select of the code bit, shared by every pin.
  wire [LB_PAT_WIDTH-1:0] code_select = {{(LB_PAT_WIDTH - 1) {1'b0}}, 1'b1} << code_bit;
  wire [LB_PAT_WIDTH-1:0] walk_number = has_count ? number - COUNT_PATTERNS : number;
  wire walk_zero = (walk_number >= WALK_HALF);
  wire [LB_PAT_WIDTH-1:0] walk_pin = walk_zero ? walk_number - WALK_HALF : walk_number;

  genvar pin;
  generate
    for (pin = 0; pin < N_BIDIR; pin = pin + 1) begin : g_pin
      localparam integer PIN_CODE_INT = pin + 1;
      localparam [LB_PAT_WIDTH-1:0] PIN_NUMBER = pin;
      localparam [LB_PAT_WIDTH-1:0] PIN_CODE = PIN_CODE_INT[LB_PAT_WIDTH-1:0];
      wire count_value = (|(PIN_CODE & code_select)) ^ count_complement;
      wire walk_value = (walk_pin == PIN_NUMBER) ^ walk_zero;
      assign pattern[pin] = in_count ? count_value : walk_value;
    end
  endgenerate

endmodule
