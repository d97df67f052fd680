// Discrepancy counter (leaky bucket) and fault latch: +weight for a compare
// with any disagreement (the registered any-disagreement or any stage-1 flag
// outside the self-test's pin), -1 for an agreeing one, floor 0, saturating; the
// fault latches at the edge whose new count reaches the limit or that
// decides a failed self-test. Holds the MISMATCH and FAULT record slots.

module vox_xchk_bucket #(
    parameter integer N_PINS = 16
) (
    input  wire              clk_sys,
    input  wire              rst_sys,
    input  wire              mismatch_any,
    input  wire [N_PINS-1:0] diff_o,
    input  wire [N_PINS-1:0] diff_oe,
    input  wire [N_PINS-1:0] stage_b_o,
    input  wire [N_PINS-1:0] stage_b_oe,
    input  wire [N_PINS-1:0] check_mask,
    input  wire              selftest_fail,
    input  wire [       7:0] weight,
    input  wire [      15:0] limit,
    input  wire [      15:0] fault_level,
    output wire              force_safe,
    output wire              fault,
    output wire [       1:0] fault_cause,
    output wire [      15:0] disc_count,
    output wire              m_rec_valid,
    input  wire              m_rec_ready,
    output wire [      31:0] m_rec_data
);

  `include "vox_xchk_defs.vh"

  // The 8-bit pin index relies on this range; the top level checks it too,
  // this keeps the unit safe when instanced alone.
  generate
    if (N_PINS < 1 || N_PINS > XCHK_MAX_PINS) begin : g_bad_n_pins
      vox_xchk_param_error_n_pins_must_be_1_to_256 u_param_error ();
    end
  endgenerate

  localparam [XCHK_COUNT_WIDTH-1:0] COUNT_MAX = {XCHK_COUNT_WIDTH{1'b1}};
  localparam [XCHK_COUNT_WIDTH-1:0] COUNT_ZERO = {XCHK_COUNT_WIDTH{1'b0}};
  localparam integer RECORD_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer TAG_WIDTH = EVT_TAG_MSB - EVT_TAG_LSB + 1;
  // Width of a select into an N_PINS vector.
  localparam integer PIN_SEL_WIDTH = (N_PINS > 1) ? $clog2(N_PINS) : 1;
  localparam integer WEIGHT_PAD = XCHK_COUNT_WIDTH + 1 - XCHK_WEIGHT_WIDTH;

  // ------------------------------------------------------------ counted disagreement
  // The injected pin's flags are the self-test's, never the counter's.
  wire [N_PINS-1:0] pin_flags = (diff_o | diff_oe) & ~check_mask;
  wire pin_flagged = (pin_flags != {N_PINS{1'b0}});
  // Either path counts: the two agree in a working block, and so a flag
  // stuck at 1 on any pin (which the self-test of that pin cannot see) is
  // counted, and one stuck-at-0 on either path leaves the other counting.
  wire disc_seen = mismatch_any || pin_flagged;

  // ------------------------------------------------------------ counter
  reg [XCHK_COUNT_WIDTH-1:0] count_reg;
  reg fault_reg;
  reg [1:0] fault_cause_reg;

  wire [XCHK_COUNT_WIDTH:0] weight_wide = {{WEIGHT_PAD{1'b0}}, weight};
  wire [XCHK_COUNT_WIDTH:0] count_sum = {1'b0, count_reg} + weight_wide;
  wire [XCHK_COUNT_WIDTH-1:0] count_up = count_sum[XCHK_COUNT_WIDTH] ? COUNT_MAX :
      count_sum[XCHK_COUNT_WIDTH-1:0];
  wire count_empty = (count_reg == COUNT_ZERO);
  wire [XCHK_COUNT_WIDTH-1:0] count_down = count_empty ? COUNT_ZERO : count_reg - 1'b1;
  wire [XCHK_COUNT_WIDTH-1:0] count_next = disc_seen ? count_up : count_down;

  // "New count >= limit" without the adder in front of a compare: on an
  // increment it is count >= limit - weight (the saturation sits above any
  // limit), on a decrement count > limit (only after a COMMIT lowered the
  // limit). Both compares start at flops.
  wire limit_hit = disc_seen ? (count_reg >= fault_level) : (count_reg > limit);
  wire fault_latch = !fault_reg && (limit_hit || selftest_fail);

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      count_reg       <= COUNT_ZERO;
      fault_reg       <= 1'b0;
      fault_cause_reg <= 2'b00;
    end else begin
      count_reg <= count_next;
      if (fault_latch) begin
        fault_reg       <= 1'b1;
        fault_cause_reg <= {selftest_fail, limit_hit};
      end
    end
  end

  // The outputs go safe at the latching edge itself, not one edge later.
  assign force_safe  = fault_reg || limit_hit || selftest_fail;
  assign fault       = fault_reg;
  assign fault_cause = fault_cause_reg;
  assign disc_count  = count_reg;

  // ------------------------------------------------------------ first disagreement
  // The lowest disagreeing pin of the stage-1 compare, the injected pin left
  // out; the flags with their lowest bit cleared tell whether there is more.
  wire more_pins = ((pin_flags & (pin_flags - 1'b1)) != {N_PINS{1'b0}});

  reg [XCHK_PIN_WIDTH-1:0] first_pin;
  integer pin;

  always @* begin
    first_pin = {XCHK_PIN_WIDTH{1'b0}};
    for (pin = N_PINS - 1; pin >= 0; pin = pin - 1) begin
      if (pin_flags[pin]) begin
        first_pin = pin[XCHK_PIN_WIDTH-1:0];
      end
    end
  end

  // The injected pin's flags are left out of the record as well, so that a
  // compare counted through mismatch_any alone reports no flag.
  wire [N_PINS-1:0] record_o_flags = diff_o & ~check_mask;
  wire [N_PINS-1:0] record_oe_flags = diff_oe & ~check_mask;
  wire [PIN_SEL_WIDTH-1:0] first_sel = first_pin[PIN_SEL_WIDTH-1:0];
  wire first_o_diff = record_o_flags[first_sel];
  wire first_oe_diff = record_oe_flags[first_sel];
  wire first_b_o = stage_b_o[first_sel];
  wire first_b_oe = stage_b_oe[first_sel];

  reg [RECORD_VALUE_WIDTH-1:0] mismatch_value;

  always @* begin
    mismatch_value = {RECORD_VALUE_WIDTH{1'b0}};
    mismatch_value[MISMATCH_O_DIFF_BIT] = first_o_diff;
    mismatch_value[MISMATCH_OE_DIFF_BIT] = first_oe_diff;
    // A's values as compared: B's with the differences applied.
    mismatch_value[MISMATCH_A_O_BIT] = first_b_o ^ first_o_diff;
    mismatch_value[MISMATCH_A_OE_BIT] = first_b_oe ^ first_oe_diff;
    mismatch_value[MISMATCH_B_O_BIT] = first_b_o;
    mismatch_value[MISMATCH_B_OE_BIT] = first_b_oe;
    mismatch_value[MISMATCH_MORE_BIT] = more_pins;
    mismatch_value[RECORD_PIN_MSB:RECORD_PIN_LSB] = first_pin;
  end

  reg [TAG_WIDTH-1:0] fault_tag;
  reg [RECORD_VALUE_WIDTH-1:0] fault_value;

  always @* begin
    fault_tag = {TAG_WIDTH{1'b0}};
    fault_tag[FAULT_CAUSE_LIMIT_BIT] = limit_hit;
    fault_tag[FAULT_CAUSE_SELFTEST_BIT] = selftest_fail;
    fault_value = {RECORD_VALUE_WIDTH{1'b0}};
    fault_value[XCHK_COUNT_WIDTH-1:0] = count_next;
  end

  // ------------------------------------------------------------ records
  // A MISMATCH record marks the first disagreeing compare after the counter
  // was empty; none once the fault is latched.
  wire mismatch_event = disc_seen && count_empty && !fault_reg;

  reg mismatch_valid_reg;
  reg [31:0] mismatch_data_reg;
  reg fault_valid_reg;
  reg [31:0] fault_data_reg;
  reg lost_pending_reg;

  // A waiting MISMATCH is always older than the FAULT (none is made after
  // the latch), so it is offered first.
  wire rec_handshake = m_rec_valid && m_rec_ready;
  wire mismatch_pop = rec_handshake && mismatch_valid_reg;
  wire fault_pop = rec_handshake && !mismatch_valid_reg;

  // A slot handed over in this cycle is free for a new record. The FAULT
  // slot is written once per rst_sys and is empty then.
  wire mismatch_push = mismatch_event && (!mismatch_valid_reg || mismatch_pop);
  wire mismatch_drop = mismatch_event && !mismatch_push;
  wire mismatch_lost = lost_pending_reg;
  // A MISMATCH dropped at the latching edge is older than the FAULT.
  wire fault_lost = (lost_pending_reg && !mismatch_push) || mismatch_drop;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      mismatch_valid_reg <= 1'b0;
      mismatch_data_reg  <= 32'd0;
      fault_valid_reg    <= 1'b0;
      fault_data_reg     <= 32'd0;
      lost_pending_reg   <= 1'b0;
    end else begin
      if (mismatch_push) begin
        mismatch_valid_reg <= 1'b1;
        mismatch_data_reg <= {
          EVT_MISMATCH, mismatch_lost, first_pin[TAG_WIDTH-1:0], mismatch_value
        };
      end else if (mismatch_pop) begin
        mismatch_valid_reg <= 1'b0;
      end

      if (fault_latch) begin
        fault_valid_reg <= 1'b1;
        fault_data_reg  <= {EVT_FAULT, fault_lost, fault_tag, fault_value};
      end else if (fault_pop) begin
        fault_valid_reg <= 1'b0;
      end

      if (mismatch_push || fault_latch) begin
        lost_pending_reg <= 1'b0;
      end else if (mismatch_drop) begin
        lost_pending_reg <= 1'b1;
      end
    end
  end

  assign m_rec_valid = mismatch_valid_reg || fault_valid_reg;
  assign m_rec_data  = mismatch_valid_reg ? mismatch_data_reg : fault_data_reg;

endmodule
