// Configuration controller: the shadow set (safe set, MISMATCH_WEIGHT,
// FAULT_LIMIT, SELFTEST_PERIOD), committed whole in one clk_sys cycle unless
// the fault is latched; comparator self-test starts; READs of either set,
// STATUS and the counts. The common vox_cfg_front holds the input and record
// registers, the checks, the poison and the commit count.

module vox_xchk_cfg_ctrl #(
    parameter integer              N_PINS                = 16,
    parameter         [N_PINS-1:0] RESET_SAFE_O          = {N_PINS{1'b0}},
    parameter         [N_PINS-1:0] RESET_SAFE_OE         = {N_PINS{1'b0}},
    parameter integer              RESET_MISMATCH_WEIGHT = 4,
    parameter integer              RESET_FAULT_LIMIT     = 32,
    parameter integer              RESET_SELFTEST_PERIOD = 0
) (
    input  wire              clk_sys,
    input  wire              rst_sys,
    input  wire              s_cfg_valid,
    output wire              s_cfg_ready,
    input  wire [      31:0] s_cfg_data,
    input  wire              fault,
    input  wire              force_safe,
    input  wire [       1:0] fault_cause,
    input  wire [      15:0] disc_count,
    input  wire [      19:0] sweep_count,
    output wire [N_PINS-1:0] safe_o,
    output wire [N_PINS-1:0] safe_oe,
    output wire [       7:0] weight,
    output wire [      15:0] limit,
    output wire [      15:0] fault_level,
    output wire [      15:0] sweep_period,
    output wire              selftest_start,
    output wire [       7:0] selftest_pin,
    input  wire              selftest_busy,
    output wire              m_rec_valid,
    input  wire              m_rec_ready,
    output wire [      31:0] m_rec_data
);

  `include "vox_xchk_defs.vh"

  localparam integer N_BANKS = (N_PINS + CFG_BANK_WIDTH - 1) / CFG_BANK_WIDTH;
  localparam integer BANK_SEL_WIDTH = $clog2(CFG_MAX_BANKS);
  // Pin vectors are widened to every addressable bank so that a bank select
  // is always in range; the bits beyond N_PINS are constant 0.
  localparam integer PADDED_PINS = CFG_MAX_BANKS * CFG_BANK_WIDTH;
  localparam integer RECORD_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer WORD_VALUE_WIDTH = CFG_VALUE_MSB - CFG_VALUE_LSB + 1;
  localparam [XCHK_WEIGHT_WIDTH-1:0] RESET_WEIGHT = RESET_MISMATCH_WEIGHT[XCHK_WEIGHT_WIDTH-1:0];
  localparam [XCHK_LIMIT_WIDTH-1:0] RESET_LIMIT = RESET_FAULT_LIMIT[XCHK_LIMIT_WIDTH-1:0];
  localparam integer WEIGHT_PAD = XCHK_LIMIT_WIDTH - XCHK_WEIGHT_WIDTH;
  localparam [XCHK_LIMIT_WIDTH-1:0] RESET_LEVEL = RESET_LIMIT - {{WEIGHT_PAD{1'b0}}, RESET_WEIGHT};
  localparam [XCHK_PERIOD_WIDTH-1:0] RESET_PERIOD = RESET_SELFTEST_PERIOD[XCHK_PERIOD_WIDTH-1:0];
  localparam [XCHK_PERIOD_WIDTH-1:0] MIN_PERIOD = SELFTEST_MIN_PERIOD[XCHK_PERIOD_WIDTH-1:0];

  // The padding and the reset set rely on these ranges; the top level checks
  // them too, this keeps the unit safe when instanced alone.
  generate
    if (N_PINS < 1 || N_PINS > PADDED_PINS) begin : g_bad_n_pins
      vox_xchk_param_error_n_pins_must_be_1_to_256 u_param_error ();
    end
    if (RESET_MISMATCH_WEIGHT < 1 || RESET_MISMATCH_WEIGHT > {XCHK_WEIGHT_WIDTH{1'b1}})
    begin : g_bad_weight
      vox_xchk_param_error_reset_mismatch_weight_must_be_1_to_255 u_param_error ();
    end
    if (RESET_FAULT_LIMIT < RESET_MISMATCH_WEIGHT || RESET_FAULT_LIMIT > {XCHK_LIMIT_WIDTH{1'b1}})
    begin : g_bad_limit
      vox_xchk_param_error_reset_fault_limit_must_be_weight_to_65535 u_param_error ();
    end
    if (RESET_SELFTEST_PERIOD != 0 && (RESET_SELFTEST_PERIOD < SELFTEST_MIN_PERIOD ||
        RESET_SELFTEST_PERIOD > {XCHK_PERIOD_WIDTH{1'b1}}))
    begin : g_bad_period
      vox_xchk_param_error_reset_selftest_period_must_be_0_or_7_to_65535 u_param_error ();
    end
  endgenerate

  // ------------------------------------------------------------ front end
  wire [7:0] word_index;
  wire [WORD_VALUE_WIDTH-1:0] word_value;
  wire word_is_read;
  wire word_is_shadow_read;
  wire [5:0] word_field_index;
  wire word_is_command;
  wire field_ok;
  wire value_ok;
  wire value_low;
  wire [RECORD_VALUE_WIDTH-1:0] read_value;
  wire [RECORD_VALUE_WIDTH-1:0] refuse_code;
  wire write_en;
  wire commit_en;
  wire reload_en;
  wire command_en;
  wire poisoned;
  wire [RECORD_VALUE_WIDTH-1:0] commit_count;

  // No word is held: a SELFTEST that cannot start is refused (code 7), not
  // delayed, and the COMMIT record is sent when the COMMIT applies.
  vox_cfg_front #(
      .COMMIT_ACK(0)
  ) u_front (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .s_cfg_valid     (s_cfg_valid),
      .s_cfg_ready     (s_cfg_ready),
      .s_cfg_data      (s_cfg_data),
      // Every word applies one edge after its handshake, so neither the
      // word's presence nor its verdict is needed here; no acknowledge.
      /* verilator lint_off PINCONNECTEMPTY */
      .word_valid      (),
      .word_ok         (),
      .commit_ack_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .word_index      (word_index),
      .word_value      (word_value),
      .word_is_read    (word_is_read),
      .word_is_shadow  (word_is_shadow_read),
      .word_field      (word_field_index),
      .word_is_command (word_is_command),
      .field_ok        (field_ok),
      .value_ok        (value_ok),
      .value_low       (value_low),
      .read_value      (read_value),
      .refuse_code     (refuse_code),
      .word_hold       (1'b0),
      .commit_ack_valid(1'b0),
      .write_en        (write_en),
      .commit_en       (commit_en),
      .reload_en       (reload_en),
      .command_en      (command_en),
      .poisoned        (poisoned),
      .commit_count    (commit_count),
      .m_rec_valid     (m_rec_valid),
      .m_rec_ready     (m_rec_ready),
      .m_rec_data      (m_rec_data)
  );

  // Index bit 6 marks the commands in a write; they are not fields.
  wire word_names_field = !word_is_command;
  wire [7:0] word_field = {2'b00, word_field_index};
  wire [BANK_SEL_WIDTH-1:0] word_bank = word_field[BANK_SEL_WIDTH-1:0];
  // Field with the bank number cleared, as an index of the field map.
  wire [7:0] word_field_base = {word_field[7:BANK_SEL_WIDTH], {BANK_SEL_WIDTH{1'b0}}};

  // ------------------------------------------------------------ state
  reg [N_PINS-1:0] shadow_o_reg;
  reg [N_PINS-1:0] shadow_oe_reg;
  reg [XCHK_WEIGHT_WIDTH-1:0] shadow_weight_reg;
  reg [XCHK_LIMIT_WIDTH-1:0] shadow_limit_reg;
  reg [XCHK_PERIOD_WIDTH-1:0] shadow_period_reg;
  reg [N_PINS-1:0] active_o_reg;
  reg [N_PINS-1:0] active_oe_reg;
  reg [XCHK_WEIGHT_WIDTH-1:0] active_weight_reg;
  reg [XCHK_LIMIT_WIDTH-1:0] active_limit_reg;
  reg [XCHK_PERIOD_WIDTH-1:0] active_period_reg;
  // limit - weight of the active set, kept as a flop so that the fault
  // compare needs no subtractor.
  reg [XCHK_LIMIT_WIDTH-1:0] active_level_reg;

  // The set a READ reads: the shadow for a shadow READ, else the active set.
  wire [N_PINS-1:0] read_o_set = word_is_shadow_read ? shadow_o_reg : active_o_reg;
  wire [N_PINS-1:0] read_oe_set = word_is_shadow_read ? shadow_oe_reg : active_oe_reg;
  wire [XCHK_WEIGHT_WIDTH-1:0] read_weight_set =
      word_is_shadow_read ? shadow_weight_reg : active_weight_reg;
  wire [XCHK_LIMIT_WIDTH-1:0] read_limit_set =
      word_is_shadow_read ? shadow_limit_reg : active_limit_reg;
  wire [XCHK_PERIOD_WIDTH-1:0] read_period_set =
      word_is_shadow_read ? shadow_period_reg : active_period_reg;

  reg [PADDED_PINS-1:0] pin_exists;
  reg [PADDED_PINS-1:0] read_o_padded;
  reg [PADDED_PINS-1:0] read_oe_padded;

  always @* begin
    pin_exists = {PADDED_PINS{1'b0}};
    pin_exists[N_PINS-1:0] = {N_PINS{1'b1}};
    read_o_padded = {PADDED_PINS{1'b0}};
    read_o_padded[N_PINS-1:0] = read_o_set;
    read_oe_padded = {PADDED_PINS{1'b0}};
    read_oe_padded[N_PINS-1:0] = read_oe_set;
  end

  // ------------------------------------------------------------ field table
  wire [CFG_BANK_WIDTH-1:0] bank_pins = pin_exists[word_bank*CFG_BANK_WIDTH+:CFG_BANK_WIDTH];
  wire bank_in_range = ({1'b0, word_bank} < N_BANKS[BANK_SEL_WIDTH:0]);
  wire field_is_bank_o = word_names_field && (word_field_base == CFG_SAFE_O_BASE) && bank_in_range;
  wire field_is_bank_oe = word_names_field && (word_field_base == CFG_SAFE_OE_BASE) && bank_in_range;
  wire field_is_weight = word_names_field && (word_field == CFG_WEIGHT);
  wire field_is_limit = word_names_field && (word_field == CFG_LIMIT);
  wire field_is_period = word_names_field && (word_field == CFG_SELFTEST_PERIOD);
  wire field_is_bank = field_is_bank_o || field_is_bank_oe;
  wire field_is_status = word_names_field && (word_field == CFG_STATUS);
  wire field_is_commit_count = word_names_field && (word_field == CFG_COMMIT_COUNT);
  wire field_is_disc_count = word_names_field && (word_field == CFG_DISC_COUNT);
  wire field_is_sweep_count = word_names_field && (word_field == CFG_SWEEP_COUNT);
  wire field_is_read_only = field_is_status || field_is_commit_count || field_is_disc_count ||
      field_is_sweep_count;
  wire field_is_writable = field_is_bank || field_is_weight || field_is_limit || field_is_period;
  wire word_is_commit = (word_index == CFG_COMMIT);
  wire word_is_selftest = (word_index == CFG_SELFTEST);

  // The read-only fields have no shadow and cannot be written: only an active
  // READ names them. SELFTEST is the unit's one command; COMMIT and DISCARD
  // are the front end's.
  wire read_only_ok = field_is_read_only && word_is_read && !word_is_shadow_read;
  assign field_ok = field_is_writable || read_only_ok || word_is_selftest;

  // Bits outside a field must be 0: above a bank's 16 pins, beyond N_PINS
  // in the last bank, above the weight's 8 and the limit's and the period's
  // 16 bits, above the SELFTEST pin number (which must name a pin). The
  // front end checks the value of a READ, COMMIT and DISCARD.
  wire bank_value_ok = (word_value[WORD_VALUE_WIDTH-1:CFG_BANK_WIDTH] == 0) &&
      ((word_value[CFG_BANK_WIDTH-1:0] & ~bank_pins) == 0);
  wire weight_value_ok = (word_value[WORD_VALUE_WIDTH-1:XCHK_WEIGHT_WIDTH] == 0);
  wire limit_value_ok = (word_value[WORD_VALUE_WIDTH-1:XCHK_LIMIT_WIDTH] == 0);
  wire period_value_ok = (word_value[WORD_VALUE_WIDTH-1:XCHK_PERIOD_WIDTH] == 0);
  wire selftest_value_ok = (word_value[WORD_VALUE_WIDTH-1:XCHK_PIN_WIDTH] == 0) &&
      ({1'b0, word_value[XCHK_PIN_WIDTH-1:0]} < N_PINS[XCHK_PIN_WIDTH:0]);
  wire value_is_zero = (word_value == 0);
  assign value_ok = field_is_bank ? bank_value_ok :
                    field_is_weight ? weight_value_ok :
                    field_is_limit ? limit_value_ok :
                    field_is_period ? period_value_ok : selftest_value_ok;
  // A nonzero self-test period below SELFTEST_MIN_PERIOD could not be kept
  // under the injector's busy rule; 0 turns the sweep off.
  wire period_too_short = !value_is_zero && (word_value[XCHK_PERIOD_WIDTH-1:0] < MIN_PERIOD);
  assign value_low = ((field_is_weight || field_is_limit) && value_is_zero) ||
      (field_is_period && period_too_short);

  // The commit rule. The lock is the latched fault or the output stage's
  // force_safe (which includes the fault that latches at this edge), so a
  // COMMIT applied at the fault-latching edge cannot change the latched
  // fault's safe set; a shadow whose limit is below its weight is refused.
  // A SELFTEST while one runs or cools down, or while the sweep is due, is
  // refused, so that a stream of SELFTEST words cannot keep a pin out of the
  // comparison nor hold the sweep off. Both refusals depend on flops only,
  // never on a combinational input, so s_cfg_ready comes from flops only.
  wire shadow_limit_low = ({{WEIGHT_PAD{1'b0}}, shadow_weight_reg} > shadow_limit_reg);
  wire locked = fault || force_safe;
  reg [RECORD_VALUE_WIDTH-1:0] refuse_code_mux;

  always @* begin
    refuse_code_mux = {RECORD_VALUE_WIDTH{1'b0}};
    if (word_is_selftest) begin
      if (selftest_busy) begin
        refuse_code_mux = CFG_ERR_SELFTEST_BUSY;
      end
    end else if (word_is_commit) begin
      if (locked) begin
        refuse_code_mux = CFG_ERR_LOCKED;
      end else if (shadow_limit_low) begin
        refuse_code_mux = CFG_ERR_LIMIT_BELOW_WEIGHT;
      end
    end
  end

  assign refuse_code = refuse_code_mux;

  // STATUS as it stands in the cycle the READ is applied.
  reg [RECORD_VALUE_WIDTH-1:0] status_value;

  always @* begin
    status_value = {RECORD_VALUE_WIDTH{1'b0}};
    status_value[STATUS_FAULT_BIT] = fault;
    status_value[STATUS_POISONED_BIT] = poisoned;
    status_value[STATUS_CAUSE_LIMIT_BIT] = fault_cause[FAULT_CAUSE_LIMIT_BIT];
    status_value[STATUS_CAUSE_SELFTEST_BIT] = fault_cause[FAULT_CAUSE_SELFTEST_BIT];
  end

  // Every source is a flop or a gate of flops and every select comes from the
  // input register, so the value mux sits between two register stages.
  reg [RECORD_VALUE_WIDTH-1:0] read_value_mux;

  always @* begin
    read_value_mux = {RECORD_VALUE_WIDTH{1'b0}};
    if (field_is_bank_o) begin
      read_value_mux[CFG_BANK_WIDTH-1:0] = read_o_padded[word_bank*CFG_BANK_WIDTH+:CFG_BANK_WIDTH];
    end else if (field_is_bank_oe) begin
      read_value_mux[CFG_BANK_WIDTH-1:0] = read_oe_padded[word_bank*CFG_BANK_WIDTH+:CFG_BANK_WIDTH];
    end else if (field_is_weight) begin
      read_value_mux[XCHK_WEIGHT_WIDTH-1:0] = read_weight_set;
    end else if (field_is_limit) begin
      read_value_mux[XCHK_LIMIT_WIDTH-1:0] = read_limit_set;
    end else if (field_is_period) begin
      read_value_mux[XCHK_PERIOD_WIDTH-1:0] = read_period_set;
    end else if (field_is_status) begin
      read_value_mux = status_value;
    end else if (field_is_commit_count) begin
      read_value_mux = commit_count;
    end else if (field_is_sweep_count) begin
      read_value_mux = sweep_count;
    end else begin
      read_value_mux[XCHK_COUNT_WIDTH-1:0] = disc_count;
    end
  end

  assign read_value = read_value_mux;

  // ------------------------------------------------------------ next state
  // A bank write replaces the 16 pins of the addressed bank; pin p sits in
  // bank p / 16 at bit p % 16 of the value.
  wire [CFG_MAX_BANKS-1:0] bank_select = {{(CFG_MAX_BANKS - 1) {1'b0}}, 1'b1} << word_bank;
  wire [       N_PINS-1:0] shadow_o_written;
  wire [       N_PINS-1:0] shadow_oe_written;

  genvar pin;
  generate
    for (pin = 0; pin < N_PINS; pin = pin + 1) begin : g_pin
      assign shadow_o_written[pin] = bank_select[pin/CFG_BANK_WIDTH] ?
          word_value[pin%CFG_BANK_WIDTH] : shadow_o_reg[pin];
      assign shadow_oe_written[pin] = bank_select[pin/CFG_BANK_WIDTH] ?
          word_value[pin%CFG_BANK_WIDTH] : shadow_oe_reg[pin];
    end
  endgenerate

  wire                         write_o = write_en && field_is_bank_o;
  wire                         write_oe = write_en && field_is_bank_oe;
  wire                         write_weight = write_en && field_is_weight;
  wire                         write_limit = write_en && field_is_limit;
  wire                         write_period = write_en && field_is_period;

  reg  [           N_PINS-1:0] shadow_o_next;
  reg  [           N_PINS-1:0] shadow_oe_next;
  reg  [XCHK_WEIGHT_WIDTH-1:0] shadow_weight_next;
  reg  [ XCHK_LIMIT_WIDTH-1:0] shadow_limit_next;
  reg  [XCHK_PERIOD_WIDTH-1:0] shadow_period_next;

  always @* begin
    shadow_o_next = shadow_o_reg;
    shadow_oe_next = shadow_oe_reg;
    shadow_weight_next = shadow_weight_reg;
    shadow_limit_next = shadow_limit_reg;
    shadow_period_next = shadow_period_reg;
    if (reload_en) begin
      shadow_o_next = active_o_reg;
      shadow_oe_next = active_oe_reg;
      shadow_weight_next = active_weight_reg;
      shadow_limit_next = active_limit_reg;
      shadow_period_next = active_period_reg;
    end else if (write_o) begin
      shadow_o_next = shadow_o_written;
    end else if (write_oe) begin
      shadow_oe_next = shadow_oe_written;
    end else if (write_weight) begin
      shadow_weight_next = word_value[XCHK_WEIGHT_WIDTH-1:0];
    end else if (write_limit) begin
      shadow_limit_next = word_value[XCHK_LIMIT_WIDTH-1:0];
    end else if (write_period) begin
      shadow_period_next = word_value[XCHK_PERIOD_WIDTH-1:0];
    end
  end

  // The whole shadow moves into the active set in the one cycle that commits.
  // The commit rule keeps shadow limit >= shadow weight, so the level does
  // not wrap.
  wire commit_fire = commit_en;
  wire [XCHK_LIMIT_WIDTH-1:0] shadow_level =
      shadow_limit_reg - {{WEIGHT_PAD{1'b0}}, shadow_weight_reg};
  wire [N_PINS-1:0] active_o_next = commit_fire ? shadow_o_reg : active_o_reg;
  wire [N_PINS-1:0] active_oe_next = commit_fire ? shadow_oe_reg : active_oe_reg;
  wire [XCHK_WEIGHT_WIDTH-1:0] active_weight_next =
      commit_fire ? shadow_weight_reg : active_weight_reg;
  wire [XCHK_LIMIT_WIDTH-1:0] active_limit_next = commit_fire ? shadow_limit_reg : active_limit_reg;
  wire [XCHK_LIMIT_WIDTH-1:0] active_level_next = commit_fire ? shadow_level : active_level_reg;
  wire [XCHK_PERIOD_WIDTH-1:0] active_period_next =
      commit_fire ? shadow_period_reg : active_period_reg;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      shadow_o_reg      <= RESET_SAFE_O;
      shadow_oe_reg     <= RESET_SAFE_OE;
      shadow_weight_reg <= RESET_WEIGHT;
      shadow_limit_reg  <= RESET_LIMIT;
      shadow_period_reg <= RESET_PERIOD;
      active_o_reg      <= RESET_SAFE_O;
      active_oe_reg     <= RESET_SAFE_OE;
      active_weight_reg <= RESET_WEIGHT;
      active_limit_reg  <= RESET_LIMIT;
      active_level_reg  <= RESET_LEVEL;
      active_period_reg <= RESET_PERIOD;
    end else begin
      shadow_o_reg      <= shadow_o_next;
      shadow_oe_reg     <= shadow_oe_next;
      shadow_weight_reg <= shadow_weight_next;
      shadow_limit_reg  <= shadow_limit_next;
      shadow_period_reg <= shadow_period_next;
      active_o_reg      <= active_o_next;
      active_oe_reg     <= active_oe_next;
      active_weight_reg <= active_weight_next;
      active_limit_reg  <= active_limit_next;
      active_level_reg  <= active_level_next;
      active_period_reg <= active_period_next;
    end
  end

  assign safe_o         = active_o_reg;
  assign safe_oe        = active_oe_reg;
  assign weight         = active_weight_reg;
  assign limit          = active_limit_reg;
  assign fault_level    = active_level_reg;
  assign sweep_period   = active_period_reg;
  // The front end's command strobe: SELFTEST is the unit's only command.
  assign selftest_start = command_en;
  assign selftest_pin   = word_value[XCHK_PIN_WIDTH-1:0];

endmodule
