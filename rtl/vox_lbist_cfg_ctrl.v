// vox_lbist configuration controller: the shadow and active sets (drive
// mask, HALF, SAMPLE_DLY, PATTERN_SET), COMMIT locked during a run, START
// and ABORT, READs of the results. The common vox_cfg_front holds the input
// and record registers, the checks, the poison and the commit count.

module vox_lbist_cfg_ctrl #(
    parameter integer               N_BIDIR           = 16,
    parameter integer               IR_LEN            = 5,
    parameter         [N_BIDIR-1:0] RESET_DRIVE_MASK  = {N_BIDIR{1'b0}},
    parameter integer               RESET_HALF        = 4,
    parameter integer               RESET_SAMPLE_DLY  = 4,
    parameter integer               RESET_PATTERN_SET = 1
) (
    input  wire                 clk_sys,
    input  wire                 rst_sys,
    input  wire                 s_cfg_valid,
    output wire                 s_cfg_ready,
    input  wire [         31:0] s_cfg_data,
    // Run state and results
    input  wire                 busy,
    input  wire                 run_end,
    input  wire                 done,
    input  wire                 pass,
    input  wire                 not_ext,
    input  wire                 sending,
    input  wire [          3:0] cause,
    input  wire [          9:0] first_fail,
    input  wire [          8:0] fail_count,
    input  wire [         19:0] run_cycles,
    input  wire [         31:0] idcode_seen,
    input  wire [   IR_LEN-1:0] ir_seen,
    input  wire [2*N_BIDIR-1:0] kinds,
    // Active set and commands
    output wire [  N_BIDIR-1:0] drive_mask,
    output wire [         15:0] half,
    output wire [         15:0] sample_dly,
    output wire [          1:0] pattern_set,
    output wire                 start_cmd,
    output wire                 abort_cmd,
    // Records
    output wire                 m_rec_valid,
    input  wire                 m_rec_ready,
    output wire [         31:0] m_rec_data
);

  `include "vox_jtag_master_defs.vh"
  `include "vox_lbist_defs.vh"

  localparam integer N_BANKS = (N_BIDIR + LB_BANK_WIDTH - 1) / LB_BANK_WIDTH;
  localparam integer BANK_SEL_WIDTH = $clog2(LB_MAX_BANKS);
  localparam integer PADDED_PINS = LB_MAX_BANKS * LB_BANK_WIDTH;
  localparam integer RECORD_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer WORD_VALUE_WIDTH = CFG_VALUE_MSB - CFG_VALUE_LSB + 1;
  localparam [LB_HALF_WIDTH-1:0] RESET_HALF_VALUE = RESET_HALF[LB_HALF_WIDTH-1:0];
  localparam [LB_HALF_WIDTH-1:0] RESET_DLY_VALUE = RESET_SAMPLE_DLY[LB_HALF_WIDTH-1:0];
  localparam [LB_PATSET_WIDTH-1:0] RESET_PATSET_VALUE = RESET_PATTERN_SET[LB_PATSET_WIDTH-1:0];
  localparam [LB_HALF_WIDTH-1:0] MIN_HALF = LB_MIN_HALF[LB_HALF_WIDTH-1:0];
  localparam [BANK_SEL_WIDTH:0] BANK_COUNT = N_BANKS[BANK_SEL_WIDTH:0];
  // Kind fields: two per bank, 8 pins each.
  localparam integer KIND_PINS = 8;

  generate
    if (N_BIDIR < 1 || N_BIDIR > PADDED_PINS) begin : g_bad_n_bidir
      vox_lbist_param_error_n_bidir_must_be_1_to_256 u_param_error ();
    end
  endgenerate

  // ------------------------------------------------------------ front end
  wire [                   7:0] word_index;
  wire [  WORD_VALUE_WIDTH-1:0] word_value;
  wire                          word_is_read;
  wire                          word_is_shadow_read;
  wire [                   5:0] word_field;
  wire                          word_is_command;
  wire                          field_ok;
  wire                          value_ok;
  wire                          value_low;
  wire [RECORD_VALUE_WIDTH-1:0] read_value;
  wire [RECORD_VALUE_WIDTH-1:0] refuse_code;
  wire                          write_en;
  wire                          commit_en;
  wire                          reload_en;
  wire                          command_en;
  wire                          poisoned;
  wire [RECORD_VALUE_WIDTH-1:0] commit_count;

  // No word is held: START, ABORT and a COMMIT that cannot apply are
  // refused, not delayed.
  vox_cfg_front #(
      .COMMIT_ACK(0)
  ) u_front (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .s_cfg_valid     (s_cfg_valid),
      .s_cfg_ready     (s_cfg_ready),
      .s_cfg_data      (s_cfg_data),
      // Every word applies one edge after its handshake; no acknowledge.
      /* verilator lint_off PINCONNECTEMPTY */
      .word_valid      (),
      .word_ok         (),
      .commit_ack_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .word_index      (word_index),
      .word_value      (word_value),
      .word_is_read    (word_is_read),
      .word_is_shadow  (word_is_shadow_read),
      .word_field      (word_field),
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

  wire                       word_names_field = !word_is_command;
  wire [ BANK_SEL_WIDTH-1:0] word_bank = word_field[BANK_SEL_WIDTH-1:0];
  wire                       bank_in_range = ({1'b0, word_bank} < BANK_COUNT);
  // Kind field 0x20 + 2b + h: bank b, half h.
  wire [                4:0] kind_field = word_field[4:0];
  wire                       kind_in_range = ({1'b0, kind_field[4:1]} < BANK_COUNT);

  // ------------------------------------------------------------ state
  reg  [        N_BIDIR-1:0] shadow_mask_reg;
  reg  [  LB_HALF_WIDTH-1:0] shadow_half_reg;
  reg  [  LB_HALF_WIDTH-1:0] shadow_dly_reg;
  reg  [LB_PATSET_WIDTH-1:0] shadow_patset_reg;
  reg  [        N_BIDIR-1:0] active_mask_reg;
  reg  [  LB_HALF_WIDTH-1:0] active_half_reg;
  reg  [  LB_HALF_WIDTH-1:0] active_dly_reg;
  reg  [LB_PATSET_WIDTH-1:0] active_patset_reg;

  reg  [    PADDED_PINS-1:0] pin_exists;
  reg  [    PADDED_PINS-1:0] read_mask_padded;
  reg  [  2*PADDED_PINS-1:0] kinds_padded;

  always @* begin
    pin_exists = {PADDED_PINS{1'b0}};
    pin_exists[N_BIDIR-1:0] = {N_BIDIR{1'b1}};
    read_mask_padded = {PADDED_PINS{1'b0}};
    read_mask_padded[N_BIDIR-1:0] = word_is_shadow_read ? shadow_mask_reg : active_mask_reg;
    kinds_padded = {2 * PADDED_PINS{1'b0}};
    kinds_padded[2*N_BIDIR-1:0] = kinds;
  end

  // ------------------------------------------------------------ field table
  wire field_is_mask = word_names_field && (word_field[5:4] == CFG_DRIVE_BASE[5:4]) &&
      bank_in_range;
  wire field_is_half = word_names_field && (word_field == CFG_HALF);
  wire field_is_dly = word_names_field && (word_field == CFG_SAMPLE_DLY);
  wire field_is_patset = word_names_field && (word_field == CFG_PATTERN_SET);
  wire field_is_writable = field_is_mask || field_is_half || field_is_dly || field_is_patset;
  wire field_is_kind = word_names_field && (word_field[5] == CFG_KIND_BASE[5]) && kind_in_range;
  wire field_is_result = word_names_field && (word_field >= CFG_STATUS) &&
      (word_field <= CFG_IR_CAPTURE);
  wire field_is_read_only = field_is_kind || field_is_result;
  wire word_is_start = (word_index == CFG_START);
  wire word_is_abort = (word_index == CFG_ABORT);
  wire word_is_commit = (word_index == CFG_COMMIT);

  wire read_only_ok = field_is_read_only && word_is_read && !word_is_shadow_read;
  assign field_ok = field_is_writable || read_only_ok || word_is_start || word_is_abort;

  wire [CFG_VALUE_MSB:LB_HALF_WIDTH] value_high = word_value[WORD_VALUE_WIDTH-1:LB_HALF_WIDTH];
  wire [LB_BANK_WIDTH-1:0] bank_pins = pin_exists[word_bank*LB_BANK_WIDTH+:LB_BANK_WIDTH];
  wire mask_value_ok = (value_high == 0) && ((word_value[LB_BANK_WIDTH-1:0] & ~bank_pins) == 0);
  wire half_value_ok = (value_high == 0);
  wire patset_value_ok = (word_value[WORD_VALUE_WIDTH-1:LB_PATSET_WIDTH] == 0);
  wire value_is_zero = (word_value == 0);
  assign value_ok = field_is_mask ? mask_value_ok :
                    (field_is_half || field_is_dly) ? half_value_ok :
                    field_is_patset ? patset_value_ok : value_is_zero;
  assign value_low = (field_is_half && (word_value[LB_HALF_WIDTH-1:0] < MIN_HALF)) ||
      ((field_is_dly || field_is_patset) && value_is_zero);

  // Refusals from flops only: COMMIT during a run, START during a run or
  // while the last run's records are sent, ABORT with no run. busy is still
  // high before the done edge, where the run ends: an ABORT applied there
  // comes after the run (run_end is the sequencer's done-edge strobe).
  reg [RECORD_VALUE_WIDTH-1:0] refuse_code_mux;

  always @* begin
    refuse_code_mux = {RECORD_VALUE_WIDTH{1'b0}};
    if (word_is_commit && busy) begin
      refuse_code_mux = CFG_ERR_LOCKED;
    end else if (word_is_start && (busy || sending)) begin
      refuse_code_mux = CFG_ERR_BUSY;
    end else if (word_is_abort && (!busy || run_end)) begin
      refuse_code_mux = CFG_ERR_NOT_RUNNING;
    end
  end

  assign refuse_code = refuse_code_mux;

  reg [RECORD_VALUE_WIDTH-1:0] status_value;

  always @* begin
    status_value = {RECORD_VALUE_WIDTH{1'b0}};
    status_value[STATUS_BUSY_BIT] = busy;
    status_value[STATUS_DONE_BIT] = done;
    status_value[STATUS_PASS_BIT] = pass;
    status_value[STATUS_OWNED_BIT] = not_ext;
    status_value[STATUS_POISONED_BIT] = poisoned;
    status_value[STATUS_SENDING_BIT] = sending;
  end

  reg [RECORD_VALUE_WIDTH-1:0] read_value_mux;

  always @* begin
    read_value_mux = {RECORD_VALUE_WIDTH{1'b0}};
    if (field_is_mask) begin
      read_value_mux[LB_BANK_WIDTH-1:0] = read_mask_padded[word_bank*LB_BANK_WIDTH+:LB_BANK_WIDTH];
    end else if (field_is_half) begin
      read_value_mux[LB_HALF_WIDTH-1:0] = word_is_shadow_read ? shadow_half_reg : active_half_reg;
    end else if (field_is_dly) begin
      read_value_mux[LB_HALF_WIDTH-1:0] = word_is_shadow_read ? shadow_dly_reg : active_dly_reg;
    end else if (field_is_patset) begin
      read_value_mux[LB_PATSET_WIDTH-1:0] =
          word_is_shadow_read ? shadow_patset_reg : active_patset_reg;
    end else if (field_is_kind) begin
      read_value_mux[2*KIND_PINS-1:0] = kinds_padded[kind_field*2*KIND_PINS+:2*KIND_PINS];
    end else begin
      case (word_field)
        CFG_STATUS: read_value_mux = status_value;
        CFG_COMMIT_COUNT: read_value_mux = commit_count;
        CFG_RESULT: read_value_mux[13:0] = {first_fail, cause};
        CFG_FAIL_COUNT: read_value_mux[LB_COUNT_WIDTH-1:0] = fail_count;
        CFG_RUN_CYCLES: read_value_mux = run_cycles;
        CFG_IDCODE_LO: read_value_mux[15:0] = idcode_seen[15:0];
        CFG_IDCODE_HI: read_value_mux[15:0] = idcode_seen[31:16];
        default: read_value_mux[IR_LEN-1:0] = ir_seen;
      endcase
    end
  end

  assign read_value = read_value_mux;

  // ------------------------------------------------------------ next state
  wire [LB_MAX_BANKS-1:0] bank_select = {{(LB_MAX_BANKS - 1) {1'b0}}, 1'b1} << word_bank;
  wire [     N_BIDIR-1:0] shadow_mask_written;

  genvar pin;
  generate
    for (pin = 0; pin < N_BIDIR; pin = pin + 1) begin : g_pin
      assign shadow_mask_written[pin] = bank_select[pin/LB_BANK_WIDTH] ?
          word_value[pin%LB_BANK_WIDTH] : shadow_mask_reg[pin];
    end
  endgenerate

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      shadow_mask_reg   <= RESET_DRIVE_MASK;
      shadow_half_reg   <= RESET_HALF_VALUE;
      shadow_dly_reg    <= RESET_DLY_VALUE;
      shadow_patset_reg <= RESET_PATSET_VALUE;
      active_mask_reg   <= RESET_DRIVE_MASK;
      active_half_reg   <= RESET_HALF_VALUE;
      active_dly_reg    <= RESET_DLY_VALUE;
      active_patset_reg <= RESET_PATSET_VALUE;
    end else begin
      if (reload_en) begin
        shadow_mask_reg   <= active_mask_reg;
        shadow_half_reg   <= active_half_reg;
        shadow_dly_reg    <= active_dly_reg;
        shadow_patset_reg <= active_patset_reg;
      end else if (write_en) begin
        if (field_is_mask) begin
          shadow_mask_reg <= shadow_mask_written;
        end
        if (field_is_half) begin
          shadow_half_reg <= word_value[LB_HALF_WIDTH-1:0];
        end
        if (field_is_dly) begin
          shadow_dly_reg <= word_value[LB_HALF_WIDTH-1:0];
        end
        if (field_is_patset) begin
          shadow_patset_reg <= word_value[LB_PATSET_WIDTH-1:0];
        end
      end
      // The whole shadow moves in the one cycle that commits.
      if (commit_en) begin
        active_mask_reg   <= shadow_mask_reg;
        active_half_reg   <= shadow_half_reg;
        active_dly_reg    <= shadow_dly_reg;
        active_patset_reg <= shadow_patset_reg;
      end
    end
  end

  assign drive_mask  = active_mask_reg;
  assign half        = active_half_reg;
  assign sample_dly  = active_dly_reg;
  assign pattern_set = active_patset_reg;
  assign start_cmd   = command_en && word_is_start;
  assign abort_cmd   = command_en && word_is_abort;

endmodule
