// Configuration controller: parses s_cfg words into a shadow set, commits the
// shadow into the active safe set and stall threshold in one clk_sys cycle
// when the guard allows it, reads back either set and the read-only STATUS
// and counts. The common vox_cfg_front holds the input and record registers,
// the checks, the poison and the commit count; this unit is the field table.

module vox_scan_cfg_ctrl #(
    parameter integer N_BIDIR = 16,
    parameter integer STALL_CYCLES = 800000,
    parameter [N_BIDIR-1:0] RESET_SAFE_O = {N_BIDIR{1'b0}},
    parameter [N_BIDIR-1:0] RESET_SAFE_OE = {N_BIDIR{1'b0}}
) (
    input  wire               clk_sys,
    input  wire               rst_sys,
    input  wire               s_cfg_valid,
    output wire               s_cfg_ready,
    input  wire [       31:0] s_cfg_data,
    input  wire               cfg_lock,
    input  wire [        1:0] guard_state,
    input  wire               guard_owned,
    input  wire [       19:0] stall_count,
    output wire [N_BIDIR-1:0] safe_o,
    output wire [N_BIDIR-1:0] safe_oe,
    output wire [       19:0] stall_threshold,
    output wire               m_rec_valid,
    input  wire               m_rec_ready,
    output wire [       31:0] m_rec_data
);

  `include "vox_scan_defs.vh"

  localparam integer N_BANKS = (N_BIDIR + CFG_BANK_WIDTH - 1) / CFG_BANK_WIDTH;
  localparam integer BANK_SEL_WIDTH = $clog2(CFG_MAX_BANKS);
  // Pin vectors are widened to every addressable bank so that a bank select
  // is always in range; the bits beyond N_BIDIR are constant 0.
  localparam integer PADDED_PINS = CFG_MAX_BANKS * CFG_BANK_WIDTH;
  localparam integer RECORD_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer WORD_VALUE_WIDTH = CFG_VALUE_MSB - CFG_VALUE_LSB + 1;
  localparam [STALL_COUNT_WIDTH-1:0] RESET_THRESHOLD = STALL_CYCLES[STALL_COUNT_WIDTH-1:0];

  // The padding and the reset threshold rely on these ranges; the top level
  // checks them too, this keeps the unit safe when instanced alone.
  generate
    if (N_BIDIR < 1 || N_BIDIR > PADDED_PINS) begin : g_bad_n_bidir
      vox_scan_param_error_n_bidir_must_be_1_to_256 u_param_error ();
    end
    if (STALL_CYCLES < STALL_MIN_THRESHOLD || STALL_CYCLES > {STALL_COUNT_WIDTH{1'b1}})
    begin : g_bad_stall
      vox_scan_param_error_stall_cycles_must_be_64_to_1048575 u_param_error ();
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
  wire poisoned;
  wire [RECORD_VALUE_WIDTH-1:0] commit_count;

  // The unit has no command of its own and never holds a word: every word
  // applies one edge after its handshake.
  vox_cfg_front #(
      .COMMIT_ACK(0)
  ) u_front (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .s_cfg_valid     (s_cfg_valid),
      .s_cfg_ready     (s_cfg_ready),
      .s_cfg_data      (s_cfg_data),
      // Every word applies one edge after its handshake and the unit has no
      // command: the word's presence, verdict, strobe and acknowledge go unused.
      /* verilator lint_off PINCONNECTEMPTY */
      .word_valid      (),
      .word_ok         (),
      .commit_ack_ready(),
      .command_en      (),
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
  reg [N_BIDIR-1:0] shadow_o_reg;
  reg [N_BIDIR-1:0] shadow_oe_reg;
  reg [STALL_COUNT_WIDTH-1:0] shadow_threshold_reg;
  reg [N_BIDIR-1:0] active_o_reg;
  reg [N_BIDIR-1:0] active_oe_reg;
  reg [STALL_COUNT_WIDTH-1:0] active_threshold_reg;

  // The set a READ reads: the shadow for a shadow READ, else the active set.
  wire [N_BIDIR-1:0] read_o_set = word_is_shadow_read ? shadow_o_reg : active_o_reg;
  wire [N_BIDIR-1:0] read_oe_set = word_is_shadow_read ? shadow_oe_reg : active_oe_reg;
  wire [STALL_COUNT_WIDTH-1:0] read_threshold_set =
      word_is_shadow_read ? shadow_threshold_reg : active_threshold_reg;

  reg [PADDED_PINS-1:0] pin_exists;
  reg [PADDED_PINS-1:0] read_o_padded;
  reg [PADDED_PINS-1:0] read_oe_padded;

  always @* begin
    pin_exists = {PADDED_PINS{1'b0}};
    pin_exists[N_BIDIR-1:0] = {N_BIDIR{1'b1}};
    read_o_padded = {PADDED_PINS{1'b0}};
    read_o_padded[N_BIDIR-1:0] = read_o_set;
    read_oe_padded = {PADDED_PINS{1'b0}};
    read_oe_padded[N_BIDIR-1:0] = read_oe_set;
  end

  // ------------------------------------------------------------ field table
  wire [CFG_BANK_WIDTH-1:0] bank_pins = pin_exists[word_bank*CFG_BANK_WIDTH+:CFG_BANK_WIDTH];
  wire bank_in_range = ({1'b0, word_bank} < N_BANKS[BANK_SEL_WIDTH:0]);
  wire field_is_bank_o = word_names_field && (word_field_base == CFG_SAFE_O_BASE) && bank_in_range;
  wire field_is_bank_oe = word_names_field && (word_field_base == CFG_SAFE_OE_BASE) && bank_in_range;
  wire field_is_threshold = word_names_field && (word_field == CFG_THRESHOLD);
  wire field_is_bank = field_is_bank_o || field_is_bank_oe;
  wire field_is_status = word_names_field && (word_field == CFG_STATUS);
  wire field_is_commit_count = word_names_field && (word_field == CFG_COMMIT_COUNT);
  wire field_is_stall_count = word_names_field && (word_field == CFG_STALL_COUNT);
  wire field_is_read_only = field_is_status || field_is_commit_count || field_is_stall_count;

  // The read-only fields have no shadow and cannot be written: only an active
  // READ names them. COMMIT and DISCARD are the front end's; the unit has no
  // command of its own, so every other command index is unknown.
  wire read_only_ok = field_is_read_only && word_is_read && !word_is_shadow_read;
  assign field_ok = field_is_bank || field_is_threshold || read_only_ok;

  // Bits outside a field must be 0: above a bank's 16 pins, beyond N_BIDIR
  // in the last bank, above the 20-bit threshold. The front end checks the
  // value of a READ and of its own commands.
  wire bank_value_ok = (word_value[WORD_VALUE_WIDTH-1:CFG_BANK_WIDTH] == 0) &&
      ((word_value[CFG_BANK_WIDTH-1:0] & ~bank_pins) == 0);
  wire threshold_value_ok = (word_value[WORD_VALUE_WIDTH-1:STALL_COUNT_WIDTH] == 0);
  assign value_ok = field_is_bank ? bank_value_ok : threshold_value_ok;
  assign value_low = field_is_threshold &&
      (word_value[STALL_COUNT_WIDTH-1:0] < STALL_MIN_THRESHOLD);

  // The commit rule: a COMMIT is refused whole while the guard holds the
  // lock. The lock is decided in the one cycle the COMMIT applies.
  wire word_is_commit = (word_index == CFG_COMMIT);
  assign refuse_code = (word_is_commit && cfg_lock) ? CFG_ERR_LOCKED : {RECORD_VALUE_WIDTH{1'b0}};

  // STATUS: guard state, lock, poison and ownership as they stand in the
  // cycle the READ is applied.
  reg [RECORD_VALUE_WIDTH-1:0] status_value;

  always @* begin
    status_value = {RECORD_VALUE_WIDTH{1'b0}};
    status_value[STATUS_GUARD_STATE_MSB:STATUS_GUARD_STATE_LSB] = guard_state;
    status_value[STATUS_CFG_LOCK_BIT] = cfg_lock;
    status_value[STATUS_POISONED_BIT] = poisoned;
    status_value[STATUS_OWNED_BIT] = guard_owned;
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
    end else if (field_is_status) begin
      read_value_mux = status_value;
    end else if (field_is_commit_count) begin
      read_value_mux = commit_count;
    end else if (field_is_stall_count) begin
      read_value_mux[STALL_COUNT_WIDTH-1:0] = stall_count;
    end else begin
      read_value_mux[STALL_COUNT_WIDTH-1:0] = read_threshold_set;
    end
  end

  assign read_value = read_value_mux;

  // ------------------------------------------------------------ next state
  // A bank write replaces the 16 pins of the addressed bank; pin p sits in
  // bank p / 16 at bit p % 16 of the value.
  wire [CFG_MAX_BANKS-1:0] bank_select = {{(CFG_MAX_BANKS - 1) {1'b0}}, 1'b1} << word_bank;
  wire [      N_BIDIR-1:0] shadow_o_written;
  wire [      N_BIDIR-1:0] shadow_oe_written;

  genvar pin;
  generate
    for (pin = 0; pin < N_BIDIR; pin = pin + 1) begin : g_pin
      assign shadow_o_written[pin] = bank_select[pin/CFG_BANK_WIDTH] ?
          word_value[pin%CFG_BANK_WIDTH] : shadow_o_reg[pin];
      assign shadow_oe_written[pin] = bank_select[pin/CFG_BANK_WIDTH] ?
          word_value[pin%CFG_BANK_WIDTH] : shadow_oe_reg[pin];
    end
  endgenerate

  wire                         write_o = write_en && field_is_bank_o;
  wire                         write_oe = write_en && field_is_bank_oe;
  wire                         write_threshold = write_en && field_is_threshold;

  reg  [          N_BIDIR-1:0] shadow_o_next;
  reg  [          N_BIDIR-1:0] shadow_oe_next;
  reg  [STALL_COUNT_WIDTH-1:0] shadow_threshold_next;

  always @* begin
    shadow_o_next = shadow_o_reg;
    shadow_oe_next = shadow_oe_reg;
    shadow_threshold_next = shadow_threshold_reg;
    if (reload_en) begin
      shadow_o_next = active_o_reg;
      shadow_oe_next = active_oe_reg;
      shadow_threshold_next = active_threshold_reg;
    end else if (write_o) begin
      shadow_o_next = shadow_o_written;
    end else if (write_oe) begin
      shadow_oe_next = shadow_oe_written;
    end else if (write_threshold) begin
      shadow_threshold_next = word_value[STALL_COUNT_WIDTH-1:0];
    end
  end

  // The whole shadow moves into the active set in the one cycle that commits.
  wire commit_fire = commit_en;
  wire [N_BIDIR-1:0] active_o_next = commit_fire ? shadow_o_reg : active_o_reg;
  wire [N_BIDIR-1:0] active_oe_next = commit_fire ? shadow_oe_reg : active_oe_reg;
  wire [STALL_COUNT_WIDTH-1:0] active_threshold_next =
      commit_fire ? shadow_threshold_reg : active_threshold_reg;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      shadow_o_reg         <= RESET_SAFE_O;
      shadow_oe_reg        <= RESET_SAFE_OE;
      shadow_threshold_reg <= RESET_THRESHOLD;
      active_o_reg         <= RESET_SAFE_O;
      active_oe_reg        <= RESET_SAFE_OE;
      active_threshold_reg <= RESET_THRESHOLD;
    end else begin
      shadow_o_reg         <= shadow_o_next;
      shadow_oe_reg        <= shadow_oe_next;
      shadow_threshold_reg <= shadow_threshold_next;
      active_o_reg         <= active_o_next;
      active_oe_reg        <= active_oe_next;
      active_threshold_reg <= active_threshold_next;
    end
  end

  assign safe_o          = active_o_reg;
  assign safe_oe         = active_oe_reg;
  assign stall_threshold = active_threshold_reg;

endmodule
