// Comparator self-test injector and check: on a SELFTEST word, makes the
// comparator see one chosen pin as disagreeing for one compare, then checks
// that exactly that pin was flagged on o and oe. Holds the result record
// slot; a failed check latches the fault through the discrepancy unit.

module vox_xchk_selftest #(
    parameter integer N_PINS = 16
) (
    input  wire              clk_sys,
    input  wire              rst_sys,
    input  wire              selftest_start,
    input  wire [       7:0] selftest_pin,
    input  wire [N_PINS-1:0] diff_o,
    input  wire [N_PINS-1:0] diff_oe,
    output wire [N_PINS-1:0] inject_mask,
    output wire [N_PINS-1:0] check_mask,
    output wire              selftest_fail,
    output wire              selftest_busy,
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

  localparam integer RECORD_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer TAG_WIDTH = EVT_TAG_MSB - EVT_TAG_LSB + 1;
  localparam integer COOLDOWN_WIDTH = $clog2(SELFTEST_COOLDOWN + 1);
  localparam [COOLDOWN_WIDTH-1:0] COOLDOWN_LOAD = SELFTEST_COOLDOWN[COOLDOWN_WIDTH-1:0];
  localparam [COOLDOWN_WIDTH-1:0] COOLDOWN_ONE = 1;
  localparam [COOLDOWN_WIDTH-1:0] COOLDOWN_ZERO = 0;

  // ------------------------------------------------------------ injection
  // The pin number is decoded to a one-hot mask into a flop, so that the
  // comparator sees a flop, never a decoder, in front of its multiplexer.
  reg [N_PINS-1:0] start_mask;
  integer pin;

  always @* begin
    for (pin = 0; pin < N_PINS; pin = pin + 1) begin
      start_mask[pin] = selftest_start && (selftest_pin == pin[XCHK_PIN_WIDTH-1:0]);
    end
  end

  reg [N_PINS-1:0] inject_mask_reg;
  reg [XCHK_PIN_WIDTH-1:0] inject_pin_reg;
  reg inject_valid_reg;
  reg [N_PINS-1:0] check_mask_reg;
  reg [XCHK_PIN_WIDTH-1:0] check_pin_reg;
  reg check_valid_reg;
  reg [COOLDOWN_WIDTH-1:0] cooldown_reg;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      inject_mask_reg  <= {N_PINS{1'b0}};
      inject_pin_reg   <= {XCHK_PIN_WIDTH{1'b0}};
      inject_valid_reg <= 1'b0;
      check_mask_reg   <= {N_PINS{1'b0}};
      check_pin_reg    <= {XCHK_PIN_WIDTH{1'b0}};
      check_valid_reg  <= 1'b0;
      cooldown_reg     <= COOLDOWN_ZERO;
    end else begin
      if (check_valid_reg) begin
        cooldown_reg <= COOLDOWN_LOAD;
      end else if (cooldown_reg != COOLDOWN_ZERO) begin
        cooldown_reg <= cooldown_reg - COOLDOWN_ONE;
      end
      inject_mask_reg  <= start_mask;
      inject_pin_reg   <= selftest_pin;
      inject_valid_reg <= selftest_start;
      check_mask_reg   <= inject_mask_reg;
      check_pin_reg    <= inject_pin_reg;
      check_valid_reg  <= inject_valid_reg;
    end
  end

  // Busy from the start edge to SELFTEST_COOLDOWN edges after the check
  // edge; from flops only. cfg_ctrl refuses a SELFTEST while busy.
  assign selftest_busy = inject_valid_reg || check_valid_reg || (cooldown_reg != COOLDOWN_ZERO);
  assign inject_mask = inject_mask_reg;
  assign check_mask = check_mask_reg;

  // ------------------------------------------------------------ check
  // The flags are the stage-1 flops of the injected compare. A check with
  // no pin in its mask cannot see the pin and so fails.
  wire seen_o = ((diff_o & check_mask_reg) != {N_PINS{1'b0}});
  wire seen_oe = ((diff_oe & check_mask_reg) != {N_PINS{1'b0}});
  wire seen_other = (((diff_o | diff_oe) & ~check_mask_reg) != {N_PINS{1'b0}});
  wire check_pass = seen_o && seen_oe && !seen_other;

  assign selftest_fail = check_valid_reg && !check_pass;

  reg [RECORD_VALUE_WIDTH-1:0] result_value;

  always @* begin
    result_value = {RECORD_VALUE_WIDTH{1'b0}};
    result_value[SELFTEST_SEEN_O_BIT] = seen_o;
    result_value[SELFTEST_SEEN_OE_BIT] = seen_oe;
    result_value[SELFTEST_SEEN_OTHER_BIT] = seen_other;
    result_value[RECORD_PIN_MSB:RECORD_PIN_LSB] = check_pin_reg;
  end

  wire [3:0] result_type = check_pass ? EVT_SELFTEST_PASS : EVT_SELFTEST_FAIL;

  // ------------------------------------------------------------ record slot
  // One slot; a result that finds it full is dropped and the sticky lost
  // flag goes to the next result that enters it. The check itself and the
  // fault never wait for the slot.
  reg result_valid_reg;
  reg [31:0] result_data_reg;
  reg lost_pending_reg;

  wire result_pop = m_rec_valid && m_rec_ready;
  wire result_push = check_valid_reg && (!result_valid_reg || result_pop);
  wire result_drop = check_valid_reg && !result_push;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      result_valid_reg <= 1'b0;
      result_data_reg  <= 32'd0;
      lost_pending_reg <= 1'b0;
    end else begin
      if (result_push) begin
        result_valid_reg <= 1'b1;
        result_data_reg <= {
          result_type, lost_pending_reg, check_pin_reg[TAG_WIDTH-1:0], result_value
        };
      end else if (result_pop) begin
        result_valid_reg <= 1'b0;
      end

      if (result_push) begin
        lost_pending_reg <= 1'b0;
      end else if (result_drop) begin
        lost_pending_reg <= 1'b1;
      end
    end
  end

  assign m_rec_valid = result_valid_reg;
  assign m_rec_data  = result_data_reg;

endmodule
