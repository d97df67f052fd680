// Comparator self-test injector and check: a SELFTEST word or the periodic
// sweep (pins 0 .. N_PINS - 1 in turn) makes the comparator see one pin as
// disagreeing for one compare; the check passes when that pin was flagged
// on o and oe. Holds the result and sweep record slots; a failed check
// latches the fault through the discrepancy unit.

module vox_xchk_selftest #(
    parameter integer N_PINS = 16
) (
    input  wire              clk_sys,
    input  wire              rst_sys,
    input  wire              selftest_start,
    input  wire [       7:0] selftest_pin,
    input  wire [      15:0] sweep_period,
    input  wire [N_PINS-1:0] diff_o,
    input  wire [N_PINS-1:0] diff_oe,
    output wire [N_PINS-1:0] inject_mask,
    output wire [N_PINS-1:0] check_mask,
    output wire              selftest_fail,
    output wire              selftest_busy,
    output wire [      19:0] sweep_count,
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
  localparam [XCHK_PERIOD_WIDTH-1:0] PERIOD_OFF = 0;
  localparam [XCHK_PERIOD_WIDTH-1:0] WAIT_ONE = 1;
  localparam [XCHK_PERIOD_WIDTH-1:0] WAIT_MAX = {XCHK_PERIOD_WIDTH{1'b1}};
  localparam [XCHK_PIN_WIDTH-1:0] FIRST_PIN = 0;
  localparam [XCHK_PIN_WIDTH-1:0] PIN_ONE = 1;
  localparam integer LAST_PIN_INDEX = N_PINS - 1;
  localparam [XCHK_PIN_WIDTH-1:0] LAST_PIN = LAST_PIN_INDEX[XCHK_PIN_WIDTH-1:0];
  localparam [XCHK_SWEEP_COUNT_WIDTH-1:0] SWEEP_COUNT_ONE = 1;

  reg [N_PINS-1:0] inject_mask_reg;
  reg [XCHK_PIN_WIDTH-1:0] inject_pin_reg;
  reg inject_valid_reg;
  reg inject_sweep_reg;
  reg [N_PINS-1:0] check_mask_reg;
  reg [XCHK_PIN_WIDTH-1:0] check_pin_reg;
  reg check_valid_reg;
  reg check_sweep_reg;
  reg [COOLDOWN_WIDTH-1:0] cooldown_reg;
  reg [XCHK_PERIOD_WIDTH-1:0] sweep_wait_reg;
  reg [XCHK_PIN_WIDTH-1:0] sweep_pin_reg;

  // ------------------------------------------------------------ injector sharing
  // Busy from the start edge to SELFTEST_COOLDOWN edges after the check
  // edge. The sweep is due once sweep_period edges have passed since its
  // last start (or rst_sys); it starts at the first edge at which the
  // injector is free, and a SELFTEST word is refused while the sweep is
  // due, so the two never start together and the sweep never waits for the
  // config stream. Everything here comes from flops.
  wire injector_busy = inject_valid_reg || check_valid_reg || (cooldown_reg != COOLDOWN_ZERO);
  wire sweep_due = (sweep_period != PERIOD_OFF) && (sweep_wait_reg >= sweep_period);
  wire sweep_start = sweep_due && !injector_busy;
  assign selftest_busy = injector_busy || sweep_due;
  // cfg_ctrl starts only when not busy; the gate keeps the rate bound in
  // this unit whatever drives it.
  wire command_start = selftest_start && !selftest_busy;
  wire start = command_start || sweep_start;
  wire [XCHK_PIN_WIDTH-1:0] start_pin = sweep_start ? sweep_pin_reg : selftest_pin;

  // ------------------------------------------------------------ injection
  // The pin number is decoded to a one-hot mask into a flop, so that the
  // comparator sees a flop, never a decoder, in front of its multiplexer.
  reg [N_PINS-1:0] start_mask;
  integer pin;

  always @* begin
    for (pin = 0; pin < N_PINS; pin = pin + 1) begin
      start_mask[pin] = start && (start_pin == pin[XCHK_PIN_WIDTH-1:0]);
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      inject_mask_reg  <= {N_PINS{1'b0}};
      inject_pin_reg   <= {XCHK_PIN_WIDTH{1'b0}};
      inject_valid_reg <= 1'b0;
      inject_sweep_reg <= 1'b0;
      check_mask_reg   <= {N_PINS{1'b0}};
      check_pin_reg    <= {XCHK_PIN_WIDTH{1'b0}};
      check_valid_reg  <= 1'b0;
      check_sweep_reg  <= 1'b0;
      cooldown_reg     <= COOLDOWN_ZERO;
      // As if a sweep started at the reset edge.
      sweep_wait_reg   <= WAIT_ONE;
      sweep_pin_reg    <= FIRST_PIN;
    end else begin
      if (check_valid_reg) begin
        cooldown_reg <= COOLDOWN_LOAD;
      end else if (cooldown_reg != COOLDOWN_ZERO) begin
        cooldown_reg <= cooldown_reg - COOLDOWN_ONE;
      end
      // Edges since the last sweep start, saturating above any period.
      if (sweep_start) begin
        sweep_wait_reg <= WAIT_ONE;
      end else if (sweep_wait_reg != WAIT_MAX) begin
        sweep_wait_reg <= sweep_wait_reg + WAIT_ONE;
      end
      if (sweep_start) begin
        sweep_pin_reg <= (sweep_pin_reg == LAST_PIN) ? FIRST_PIN : sweep_pin_reg + PIN_ONE;
      end
      inject_mask_reg  <= start_mask;
      inject_pin_reg   <= start_pin;
      inject_valid_reg <= start;
      inject_sweep_reg <= sweep_start;
      check_mask_reg   <= inject_mask_reg;
      check_pin_reg    <= inject_pin_reg;
      check_valid_reg  <= inject_valid_reg;
      check_sweep_reg  <= inject_sweep_reg;
    end
  end

  assign inject_mask = inject_mask_reg;
  assign check_mask  = check_mask_reg;

  // ------------------------------------------------------------ check
  // The flags are the stage-1 flops of the injected compare. Only the
  // injected pin is judged: another pin's flag is a real disagreement, which
  // the discrepancy counter counts as at any other compare. A check with no
  // pin in its mask cannot see the pin and so fails.
  wire seen_o = ((diff_o & check_mask_reg) != {N_PINS{1'b0}});
  wire seen_oe = ((diff_oe & check_mask_reg) != {N_PINS{1'b0}});
  wire seen_other = (((diff_o | diff_oe) & ~check_mask_reg) != {N_PINS{1'b0}});
  wire check_pass = seen_o && seen_oe;

  assign selftest_fail = check_valid_reg && !check_pass;

  // ------------------------------------------------------------ sweep count
  wire sweep_done = check_valid_reg && check_sweep_reg && (check_pin_reg == LAST_PIN);
  wire sweep_check_fail = check_valid_reg && check_sweep_reg && !check_pass;

  reg [XCHK_SWEEP_COUNT_WIDTH-1:0] sweep_count_reg;
  reg sweep_failed_reg;

  wire [XCHK_SWEEP_COUNT_WIDTH-1:0] sweep_count_next = sweep_count_reg + SWEEP_COUNT_ONE;
  // This sweep's failures, the completing check included.
  wire sweep_any_failed = sweep_failed_reg || sweep_check_fail;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      sweep_count_reg  <= {XCHK_SWEEP_COUNT_WIDTH{1'b0}};
      sweep_failed_reg <= 1'b0;
    end else begin
      if (sweep_done) begin
        sweep_count_reg  <= sweep_count_next;
        sweep_failed_reg <= 1'b0;
      end else if (sweep_check_fail) begin
        sweep_failed_reg <= 1'b1;
      end
    end
  end

  assign sweep_count = sweep_count_reg;

  // ------------------------------------------------------------ records
  reg [RECORD_VALUE_WIDTH-1:0] result_value;
  reg [TAG_WIDTH-1:0] sweep_tag;
  reg [RECORD_VALUE_WIDTH-1:0] sweep_value;

  always @* begin
    result_value = {RECORD_VALUE_WIDTH{1'b0}};
    result_value[SELFTEST_SEEN_O_BIT] = seen_o;
    result_value[SELFTEST_SEEN_OE_BIT] = seen_oe;
    result_value[SELFTEST_SEEN_OTHER_BIT] = seen_other;
    result_value[SELFTEST_SWEEP_BIT] = check_sweep_reg;
    result_value[RECORD_PIN_MSB:RECORD_PIN_LSB] = check_pin_reg;
    sweep_tag = {TAG_WIDTH{1'b0}};
    sweep_tag[SWEEP_FAILED_TAG_BIT] = sweep_any_failed;
    sweep_value = sweep_count_next;
  end

  wire [3:0] result_type = check_pass ? EVT_SELFTEST_PASS : EVT_SELFTEST_FAIL;

  // A commanded check always reports; a sweep check only when it fails, and
  // the sweep once per completed sweep.
  wire result_event = check_valid_reg && (!check_sweep_reg || !check_pass);

  // One result slot and one sweep slot, the older offered first; a record
  // that finds its slot full is dropped and the sticky lost flag goes to
  // the next record of this source. At an edge that makes both, the result
  // is the older. The check itself and the fault never wait for the slots.
  reg result_valid_reg;
  reg [31:0] result_data_reg;
  reg sweep_valid_reg;
  reg [31:0] sweep_data_reg;
  reg sweep_older_reg;
  reg lost_pending_reg;

  wire offer_sweep = sweep_valid_reg && (!result_valid_reg || sweep_older_reg);
  wire rec_handshake = m_rec_valid && m_rec_ready;
  wire result_pop = rec_handshake && !offer_sweep;
  wire sweep_pop = rec_handshake && offer_sweep;
  wire result_push = result_event && (!result_valid_reg || result_pop);
  wire result_drop = result_event && !result_push;
  wire sweep_push = sweep_done && (!sweep_valid_reg || sweep_pop);
  wire sweep_drop = sweep_done && !sweep_push;
  wire result_lost = lost_pending_reg;
  // A result dropped at the completing edge is older than the SWEEP record.
  wire sweep_lost = (lost_pending_reg && !result_push) || result_drop;
  wire lost_next = sweep_drop || (result_drop && !sweep_push) ||
      (lost_pending_reg && !result_push && !sweep_push);

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      result_valid_reg <= 1'b0;
      result_data_reg  <= 32'd0;
      sweep_valid_reg  <= 1'b0;
      sweep_data_reg   <= 32'd0;
      sweep_older_reg  <= 1'b0;
      lost_pending_reg <= 1'b0;
    end else begin
      if (result_push) begin
        result_valid_reg <= 1'b1;
        result_data_reg  <= {result_type, result_lost, check_pin_reg[TAG_WIDTH-1:0], result_value};
      end else if (result_pop) begin
        result_valid_reg <= 1'b0;
      end

      if (sweep_push) begin
        sweep_valid_reg <= 1'b1;
        sweep_data_reg  <= {EVT_SWEEP, sweep_lost, sweep_tag, sweep_value};
      end else if (sweep_pop) begin
        sweep_valid_reg <= 1'b0;
      end

      // Which full slot is older: a SWEEP record that stays while a result
      // enters is; a SWEEP record that enters never is.
      if (sweep_push) begin
        sweep_older_reg <= 1'b0;
      end else if (result_push && sweep_valid_reg && !sweep_pop) begin
        sweep_older_reg <= 1'b1;
      end

      lost_pending_reg <= lost_next;
    end
  end

  assign m_rec_valid = result_valid_reg || sweep_valid_reg;
  assign m_rec_data  = offer_sweep ? sweep_data_reg : result_data_reg;

endmodule
