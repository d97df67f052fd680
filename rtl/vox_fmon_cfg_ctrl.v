// Configuration controller (clk_sys): parses s_cfg words into the shadow
// LOW_LIMIT/HIGH_LIMIT/WINDOW/SELFTEST_PERIOD set, commits it to the reference domain through
// the command bundle, sends CLEAR and SELFTEST, resynchronizes the reference
// domain's settings after either reset, reads back both sets, STATUS and the
// counts. The common vox_cfg_front holds the input and record registers, the
// checks, the poison and the commit count; its COMMIT record waits for the
// bundle's acknowledge.

module vox_fmon_cfg_ctrl #(
    parameter integer WINDOW = 250,
    parameter integer LOW_LIMIT = 3800,
    parameter integer HIGH_LIMIT = 4200,
    parameter integer RESP_TIMEOUT = 16,
    parameter integer SYS_PER_REF = 16,
    parameter integer SELFTEST_PERIOD = 0
) (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire        s_cfg_valid,
    output wire        s_cfg_ready,
    input  wire [31:0] s_cfg_data,
    output wire        m_cmd_valid,
    input  wire        m_cmd_ready,
    output wire [73:0] m_cmd_data,
    input  wire        fault,
    input  wire        in_range,
    input  wire        settings_stale,
    input  wire [ 7:0] selftest_count,
    input  wire [19:0] latest_count,
    input  wire        latest_complete,
    output wire        fault_sys,
    output wire        m_rec_valid,
    input  wire        m_rec_ready,
    output wire [31:0] m_rec_data
);

  `include "vox_fmon_defs.vh"

  localparam integer SYNC_STAGES = 2;
  localparam integer VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer WORD_VALUE_WIDTH = CFG_VALUE_MSB - CFG_VALUE_LSB + 1;
  // The expected count WINDOW x SYS_PER_REF must stay below the saturated
  // count, and the 16-bit field bounds WINDOW as well.
  localparam integer WINDOW_LIMIT_BY_COUNT = (COUNT_MAX_INT - 1) / SYS_PER_REF;
  localparam integer WINDOW_FIELD_MAX = (1 << WINDOW_WIDTH) - 1;
  localparam integer WINDOW_MAX_INT =
      (WINDOW_LIMIT_BY_COUNT < WINDOW_FIELD_MAX) ? WINDOW_LIMIT_BY_COUNT : WINDOW_FIELD_MAX;
  localparam [WINDOW_WIDTH-1:0] WINDOW_MAX = WINDOW_MAX_INT[WINDOW_WIDTH-1:0];
  localparam integer WINDOW_MIN_INT = RESP_TIMEOUT + WINDOW_MARGIN;
  localparam [WINDOW_WIDTH-1:0] WINDOW_MIN = WINDOW_MIN_INT[WINDOW_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] RESET_LOW = LOW_LIMIT[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] RESET_HIGH = HIGH_LIMIT[COUNT_WIDTH-1:0];
  localparam [WINDOW_WIDTH-1:0] RESET_WINDOW = WINDOW[WINDOW_WIDTH-1:0];
  localparam [PERIOD_WIDTH-1:0] RESET_PERIOD = SELFTEST_PERIOD[PERIOD_WIDTH-1:0];

  // ------------------------------------------------------------ crossings
  // Reference-domain levels, each changing at most once a window.
  wire fault_synced;
  wire in_range_synced;
  wire stale_synced;

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_fault_sync (
      .clk(clk_sys),
      .d  (fault),
      .q  (fault_synced)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_in_range_sync (
      .clk(clk_sys),
      .d  (in_range),
      .q  (in_range_synced)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_stale_sync (
      .clk(clk_sys),
      .d  (settings_stale),
      .q  (stale_synced)
  );

  // The self-test count steps once per self-test in Gray code, so each bit
  // crosses on its own and the synchronized value is the old or the new one.
  wire [SELFTEST_COUNT_WIDTH-1:0] selftest_gray_synced;
  reg  [SELFTEST_COUNT_WIDTH-1:0] selftest_count_bin;

  genvar count_bit;
  generate
    for (
        count_bit = 0; count_bit < SELFTEST_COUNT_WIDTH; count_bit = count_bit + 1
    ) begin : g_selftest_count_sync
      vox_sync_bit #(
          .STAGES(SYNC_STAGES)
      ) u_selftest_count_sync (
          .clk(clk_sys),
          .d  (selftest_count[count_bit]),
          .q  (selftest_gray_synced[count_bit])
      );
    end
  endgenerate

  integer bit_pos;
  always @* begin
    selftest_count_bin[SELFTEST_COUNT_WIDTH-1] = selftest_gray_synced[SELFTEST_COUNT_WIDTH-1];
    for (bit_pos = SELFTEST_COUNT_WIDTH - 2; bit_pos >= 0; bit_pos = bit_pos - 1) begin
      selftest_count_bin[bit_pos] = selftest_count_bin[bit_pos+1] ^ selftest_gray_synced[bit_pos];
    end
  end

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
  wire [VALUE_WIDTH-1:0] read_value;
  wire [VALUE_WIDTH-1:0] refuse_code;
  wire word_hold;
  wire word_ok;
  wire commit_ack_valid;
  wire commit_ack_ready;
  wire write_en;
  wire commit_en;
  wire reload_en;
  wire command_en;
  wire poisoned;
  wire [VALUE_WIDTH-1:0] commit_count;

  // The active set lives in the reference domain: the COMMIT record is sent
  // when the bundle acknowledges the commit (COMMIT_ACK 1), and a command
  // waits in the input register while the channel is busy (word_hold).
  vox_cfg_front #(
      .COMMIT_ACK(1)
  ) u_front (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .s_cfg_valid     (s_cfg_valid),
      .s_cfg_ready     (s_cfg_ready),
      .s_cfg_data      (s_cfg_data),
      // The strobes say when a word applies; its presence alone is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .word_valid      (),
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
      .word_hold       (word_hold),
      .word_ok         (word_ok),
      .commit_ack_valid(commit_ack_valid),
      .commit_ack_ready(commit_ack_ready),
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

  // ------------------------------------------------------------ state
  reg [COUNT_WIDTH-1:0] shadow_low_reg;
  reg [COUNT_WIDTH-1:0] shadow_high_reg;
  reg [WINDOW_WIDTH-1:0] shadow_window_reg;
  reg [PERIOD_WIDTH-1:0] shadow_period_reg;
  reg [COUNT_WIDTH-1:0] active_low_reg;
  reg [COUNT_WIDTH-1:0] active_high_reg;
  reg [WINDOW_WIDTH-1:0] active_window_reg;
  reg [PERIOD_WIDTH-1:0] active_period_reg;
  reg commit_inflight_reg;
  reg commit_ended_reg;
  reg resync_pending_reg;

  // ------------------------------------------------------------ field table
  wire field_is_low = word_names_field && (word_field == CFG_LOW_LIMIT);
  wire field_is_high = word_names_field && (word_field == CFG_HIGH_LIMIT);
  wire field_is_window = word_names_field && (word_field == CFG_WINDOW);
  wire field_is_period = word_names_field && (word_field == CFG_SELFTEST_PERIOD);
  wire field_is_setting = field_is_low || field_is_high || field_is_window || field_is_period;
  wire field_is_status = word_names_field && (word_field == CFG_STATUS);
  wire field_is_latest = word_names_field && (word_field == CFG_LATEST_COUNT);
  wire field_is_commit_count = word_names_field && (word_field == CFG_COMMIT_COUNT);
  wire field_is_read_only = field_is_status || field_is_latest || field_is_commit_count;
  wire word_is_commit = (word_index == CFG_COMMIT);
  wire word_is_clear = (word_index == CFG_CLEAR);
  wire word_is_selftest = (word_index == CFG_SELFTEST);
  wire word_is_own_command = word_is_clear || word_is_selftest;

  // The read-only fields have no shadow and cannot be written. CLEAR and
  // SELFTEST are the unit's commands; COMMIT and DISCARD the front end's.
  wire read_only_ok = field_is_read_only && word_is_read && !word_is_shadow_read;
  assign field_ok = field_is_setting || read_only_ok || word_is_own_command;

  // Bits outside a field must be 0. A HIGH_LIMIT at the saturated count
  // could never be exceeded, and a WINDOW above WINDOW_MAX would let the
  // expected count overflow. CLEAR and SELFTEST carry value 0.
  wire [COUNT_WIDTH-1:0] value_count = word_value[COUNT_WIDTH-1:0];
  wire [WINDOW_WIDTH-1:0] value_window = word_value[WINDOW_WIDTH-1:0];
  wire [PERIOD_WIDTH-1:0] value_period = word_value[PERIOD_WIDTH-1:0];
  wire period_bits_ok = (word_value[WORD_VALUE_WIDTH-1:PERIOD_WIDTH] == 0);
  wire count_bits_ok = (word_value[WORD_VALUE_WIDTH-1:COUNT_WIDTH] == 0);
  wire window_bits_ok = (word_value[WORD_VALUE_WIDTH-1:WINDOW_WIDTH] == 0);
  wire value_is_zero = (word_value == 0);
  wire window_not_above_max;

  // At ratios up to 16 the 16-bit field itself is the bound.
  generate
    if (WINDOW_MAX_INT < WINDOW_FIELD_MAX) begin : g_window_max
      assign window_not_above_max = (value_window <= WINDOW_MAX);
    end else begin : g_window_field
      assign window_not_above_max = 1'b1;
    end
  endgenerate
  assign value_ok = field_is_low ? count_bits_ok :
                    field_is_high ? count_bits_ok && (value_count != COUNT_MAX) :
                    field_is_window ? window_bits_ok && window_not_above_max :
                    field_is_period ? period_bits_ok :
                    value_is_zero;
  assign value_low = (field_is_low && (value_count == 0)) ||
      (field_is_window && (value_window < WINDOW_MIN));

  // The commit rule: a COMMIT of crossed limits is refused (the shadow is
  // kept for a correction, no poison).
  wire commit_crossed = (shadow_low_reg >= shadow_high_reg);
  assign refuse_code = (word_is_commit && commit_crossed) ? CFG_ERR_LIMITS_CROSSED :
      {VALUE_WIDTH{1'b0}};

  // ------------------------------------------------------------ command bundle
  // One command at a time. The bundle's s_ready is low from the edge after a
  // send until the word is delivered or dropped, so s_ready high means that
  // no command is in flight, and the first such cycle after a send ends that
  // command. A resync is due while the reference domain's settings are stale
  // and none is in flight. cfg_ctrl acts on that only while the bundle is
  // idle, where no command is in flight, so there a stale level is a due
  // resync, also in the first cycle after a dropped one. A due resync goes
  // before any user command, so a stream of commands cannot starve it.
  // A user command is offered only in a cycle the bundle takes it, so it is
  // never withdrawn when a resync falls due. A COMMIT holds the channel, a
  // resync included, until its record is made.
  wire resync_due = stale_synced && m_cmd_ready;
  wire resync_send = resync_pending_reg && m_cmd_ready;
  wire channel_free = !resync_pending_reg && !resync_due && !commit_inflight_reg && m_cmd_ready;
  // An accepted COMMIT, CLEAR or SELFTEST waits in the input register until
  // the channel takes it; a rejected one applies at once with its record.
  wire commit_send = word_ok && word_is_commit;
  wire word_sends = word_ok && (word_is_commit || word_is_own_command);
  assign word_hold = word_sends && !channel_free;
  // The strobes are high exactly when the word applies, which for a command
  // is a cycle the bundle takes it.
  wire user_send = commit_en || command_en;
  // The end of a COMMIT (delivered, or dropped by rst_ref) raises its
  // acknowledge, which holds until the front end takes it into a free record
  // register: a later fall of s_ready (another rst_ref) must not withdraw it.
  assign commit_ack_valid = commit_inflight_reg && (m_cmd_ready || commit_ended_reg);
  wire commit_complete = commit_ack_valid && commit_ack_ready;

  // The reference domain asks again while its settings are stale; one more
  // resync than needed is harmless, it applies the same set. A request is
  // raised only while the channel is idle, when no user command is offered.
  wire resync_request = resync_due && !resync_pending_reg && !commit_inflight_reg;

  // A resync and a CLEAR or SELFTEST carry the active set; a COMMIT the
  // shadow.
  wire send_shadow = !resync_pending_reg && commit_send;
  wire clear_send = word_ok && word_is_clear;
  wire [1:0] send_code = (resync_pending_reg || commit_send) ? CMD_SETTINGS :
                         clear_send ? CMD_CLEAR : CMD_SELFTEST;
  wire [COUNT_WIDTH-1:0] send_low = send_shadow ? shadow_low_reg : active_low_reg;
  wire [COUNT_WIDTH-1:0] send_high = send_shadow ? shadow_high_reg : active_high_reg;
  wire [WINDOW_WIDTH-1:0] send_window = send_shadow ? shadow_window_reg : active_window_reg;
  wire [PERIOD_WIDTH-1:0] send_period = send_shadow ? shadow_period_reg : active_period_reg;

  assign m_cmd_valid = resync_pending_reg || user_send;
  assign m_cmd_data  = {send_period, send_code, send_window, send_high, send_low};

  // ------------------------------------------------------------ read values
  reg [VALUE_WIDTH-1:0] status_value;

  always @* begin
    status_value = {VALUE_WIDTH{1'b0}};
    status_value[STATUS_FAULT_BIT] = fault_synced;
    status_value[STATUS_IN_RANGE_BIT] = in_range_synced;
    status_value[STATUS_POISONED_BIT] = poisoned;
    status_value[STATUS_BUSY_BIT] = !m_cmd_ready || commit_inflight_reg || resync_pending_reg;
    status_value[STATUS_COMPLETE_BIT] = latest_complete;
    status_value[STATUS_STALE_BIT] = stale_synced;
    status_value[STATUS_SELFTEST_COUNT_LSB+:SELFTEST_COUNT_WIDTH] = selftest_count_bin;
  end

  wire [COUNT_WIDTH-1:0] read_low = word_is_shadow_read ? shadow_low_reg : active_low_reg;
  wire [COUNT_WIDTH-1:0] read_high = word_is_shadow_read ? shadow_high_reg : active_high_reg;
  wire [WINDOW_WIDTH-1:0] read_window = word_is_shadow_read ? shadow_window_reg : active_window_reg;
  wire [PERIOD_WIDTH-1:0] read_period = word_is_shadow_read ? shadow_period_reg : active_period_reg;

  reg [VALUE_WIDTH-1:0] read_value_mux;

  always @* begin
    read_value_mux = {VALUE_WIDTH{1'b0}};
    if (field_is_low) begin
      read_value_mux = read_low;
    end else if (field_is_high) begin
      read_value_mux = read_high;
    end else if (field_is_window) begin
      read_value_mux[WINDOW_WIDTH-1:0] = read_window;
    end else if (field_is_period) begin
      read_value_mux[PERIOD_WIDTH-1:0] = read_period;
    end else if (field_is_status) begin
      read_value_mux = status_value;
    end else if (field_is_latest) begin
      read_value_mux = latest_count;
    end else begin
      read_value_mux = commit_count;
    end
  end

  assign read_value = read_value_mux;

  // ------------------------------------------------------------ next state
  wire write_low = write_en && field_is_low;
  wire write_high = write_en && field_is_high;
  wire write_window = write_en && field_is_window;
  wire write_period = write_en && field_is_period;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      shadow_low_reg      <= RESET_LOW;
      shadow_high_reg     <= RESET_HIGH;
      shadow_window_reg   <= RESET_WINDOW;
      shadow_period_reg   <= RESET_PERIOD;
      active_low_reg      <= RESET_LOW;
      active_high_reg     <= RESET_HIGH;
      active_window_reg   <= RESET_WINDOW;
      active_period_reg   <= RESET_PERIOD;
      commit_inflight_reg <= 1'b0;
      commit_ended_reg    <= 1'b0;
      // Both domains return to the parameter set: the reference domain
      // keeps its settings through rst_sys until this resync reaches it.
      resync_pending_reg  <= 1'b1;
    end else begin
      if (reload_en) begin
        shadow_low_reg    <= active_low_reg;
        shadow_high_reg   <= active_high_reg;
        shadow_window_reg <= active_window_reg;
        shadow_period_reg <= active_period_reg;
      end else if (write_low) begin
        shadow_low_reg <= value_count;
      end else if (write_high) begin
        shadow_high_reg <= value_count;
      end else if (write_window) begin
        shadow_window_reg <= value_window;
      end else if (write_period) begin
        shadow_period_reg <= value_period;
      end
      // The committed set is the active set from the cycle it is sent; the
      // reference domain takes it at its next window boundary.
      if (commit_en) begin
        active_low_reg      <= shadow_low_reg;
        active_high_reg     <= shadow_high_reg;
        active_window_reg   <= shadow_window_reg;
        active_period_reg   <= shadow_period_reg;
        commit_inflight_reg <= 1'b1;
      end else if (commit_complete) begin
        commit_inflight_reg <= 1'b0;
      end
      if (commit_complete) begin
        commit_ended_reg <= 1'b0;
      end else if (commit_ack_valid) begin
        commit_ended_reg <= 1'b1;
      end
      if (resync_send) begin
        resync_pending_reg <= 1'b0;
      end else if (resync_request) begin
        resync_pending_reg <= 1'b1;
      end
    end
  end

  assign fault_sys = fault_synced;

endmodule
