// Comparator and safe-biased output stage: compares A (after the skew line)
// with B per pin every cycle, drives each agreeing pin from B and each
// disagreeing pin from the safe set one edge later, and registers the
// comparison (stage 1) for the discrepancy counter, the records and the
// self-test check.

module vox_xchk_compare #(
    parameter integer              N_PINS        = 16,
    parameter         [N_PINS-1:0] RESET_SAFE_O  = {N_PINS{1'b0}},
    parameter         [N_PINS-1:0] RESET_SAFE_OE = {N_PINS{1'b0}}
) (
    input  wire              clk_sys,
    input  wire              rst_sys,
    input  wire [N_PINS-1:0] a_dly_o,
    input  wire [N_PINS-1:0] a_dly_oe,
    input  wire              a_valid,
    input  wire [N_PINS-1:0] b_o,
    input  wire [N_PINS-1:0] b_oe,
    input  wire [N_PINS-1:0] inject_mask,
    input  wire [N_PINS-1:0] safe_o,
    input  wire [N_PINS-1:0] safe_oe,
    input  wire              force_safe,
    output wire [N_PINS-1:0] out_o,
    output wire [N_PINS-1:0] out_oe,
    output wire              mismatch_any,
    output wire [N_PINS-1:0] diff_o,
    output wire [N_PINS-1:0] diff_oe,
    output wire [N_PINS-1:0] stage_b_o,
    output wire [N_PINS-1:0] stage_b_oe
);

  // The comparator's view of A: on the injected pin it is B inverted, so a
  // working comparator must flag that pin on o and oe whatever A holds. The
  // XORs are one vox_xchk_pin_compare per pin, a module kept whole through
  // synthesis, so the injection stays in front of the gates it tests.
  wire [N_PINS-1:0] view_o = (inject_mask & ~b_o) | (~inject_mask & a_dly_o);
  wire [N_PINS-1:0] view_oe = (inject_mask & ~b_oe) | (~inject_mask & a_dly_oe);
  wire [N_PINS-1:0] raw_o;
  wire [N_PINS-1:0] raw_oe;

  genvar pin_index;
  generate
    for (pin_index = 0; pin_index < N_PINS; pin_index = pin_index + 1) begin : g_pin
      vox_xchk_pin_compare u_pin_compare (
          .view_o (view_o[pin_index]),
          .view_oe(view_oe[pin_index]),
          .b_o    (b_o[pin_index]),
          .b_oe   (b_oe[pin_index]),
          .raw_o  (raw_o[pin_index]),
          .raw_oe (raw_oe[pin_index])
      );
    end
  endgenerate

  wire    [N_PINS-1:0] disagree = raw_o | raw_oe;

  // An invalid compare (skew line still filling after rst_sys) flags no pin
  // but the injected one, whose flags do not depend on A.
  wire    [N_PINS-1:0] flag_enable = {N_PINS{a_valid}} | inject_mask;
  wire    [N_PINS-1:0] flag_o = raw_o & flag_enable;
  wire    [N_PINS-1:0] flag_oe = raw_oe & flag_enable;
  // The counter never sees the injected pin.
  wire                 mismatch_any_next = a_valid && ((disagree & ~inject_mask) != {N_PINS{1'b0}});

  reg     [N_PINS-1:0] out_o_reg;
  reg     [N_PINS-1:0] out_oe_reg;
  reg     [N_PINS-1:0] out_o_next;
  reg     [N_PINS-1:0] out_oe_next;

  // Safe-biased output: a pin follows B only after an agreeing valid compare;
  // the injected pin holds its last checked value; the fault takes every pin.
  integer              pin;

  always @* begin
    for (pin = 0; pin < N_PINS; pin = pin + 1) begin
      if (force_safe) begin
        out_o_next[pin]  = safe_o[pin];
        out_oe_next[pin] = safe_oe[pin];
      end else if (inject_mask[pin]) begin
        out_o_next[pin]  = out_o_reg[pin];
        out_oe_next[pin] = out_oe_reg[pin];
      end else if (!a_valid || disagree[pin]) begin
        out_o_next[pin]  = safe_o[pin];
        out_oe_next[pin] = safe_oe[pin];
      end else begin
        out_o_next[pin]  = b_o[pin];
        out_oe_next[pin] = b_oe[pin];
      end
    end
  end

  reg              mismatch_any_reg;
  reg [N_PINS-1:0] diff_o_reg;
  reg [N_PINS-1:0] diff_oe_reg;
  reg [N_PINS-1:0] stage_b_o_reg;
  reg [N_PINS-1:0] stage_b_oe_reg;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      out_o_reg        <= RESET_SAFE_O;
      out_oe_reg       <= RESET_SAFE_OE;
      mismatch_any_reg <= 1'b0;
      diff_o_reg       <= {N_PINS{1'b0}};
      diff_oe_reg      <= {N_PINS{1'b0}};
      stage_b_o_reg    <= {N_PINS{1'b0}};
      stage_b_oe_reg   <= {N_PINS{1'b0}};
    end else begin
      out_o_reg        <= out_o_next;
      out_oe_reg       <= out_oe_next;
      mismatch_any_reg <= mismatch_any_next;
      diff_o_reg       <= flag_o;
      diff_oe_reg      <= flag_oe;
      stage_b_o_reg    <= b_o;
      stage_b_oe_reg   <= b_oe;
    end
  end

  assign out_o        = out_o_reg;
  assign out_oe       = out_oe_reg;
  assign mismatch_any = mismatch_any_reg;
  assign diff_o       = diff_o_reg;
  assign diff_oe      = diff_oe_reg;
  assign stage_b_o    = stage_b_o_reg;
  assign stage_b_oe   = stage_b_oe_reg;

endmodule
