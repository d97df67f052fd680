// One pin's comparator XORs: the comparator's view of A against B, for data
// and enable. A module of its own, kept whole through synthesis, so that the
// self-test's injection stays in front of these gates instead of being
// folded into the flag behind them.

module vox_xchk_pin_compare (
    input  wire view_o,
    input  wire view_oe,
    input  wire b_o,
    input  wire b_oe,
    output wire raw_o,
    output wire raw_oe
);

  assign raw_o  = view_o ^ b_o;
  assign raw_oe = view_oe ^ b_oe;

endmodule
