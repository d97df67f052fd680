// Limit comparators of the verdict unit: the count against a low and a high
// limit. A module of its own, kept whole through synthesis, so that the one
// pair of comparators serves the verdict and the self-test (which swaps the
// limits in front of it) and the self-test exercises the gates that judge.

module vox_fmon_limit_compare #(
    parameter integer WIDTH = 20
) (
    input  wire [WIDTH-1:0] count,
    input  wire [WIDTH-1:0] limit_low,
    input  wire [WIDTH-1:0] limit_high,
    output wire             below,
    output wire             above
);

  assign below = (count < limit_low);
  assign above = (count > limit_high);

endmodule
