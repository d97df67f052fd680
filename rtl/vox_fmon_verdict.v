// Verdict unit (clk_ref): window generator and Gray window index, response
// timeout, the verdict FSM that judges each window's clk_sys count against
// the limits it ran with, the sticky fault, the reference-domain settings,
// CLEAR, the commanded and periodic self-test, and the records written into
// the record FIFO.

module vox_fmon_verdict #(
    parameter integer WINDOW = 250,
    parameter integer LOW_LIMIT = 3800,
    parameter integer HIGH_LIMIT = 4200,
    parameter integer RESP_TIMEOUT = 16,
    parameter integer SYS_PER_REF = 16,
    parameter integer SELFTEST_PERIOD = 0
) (
    input  wire        clk_ref,
    input  wire        rst_ref,
    input  wire        s_count_valid,
    output wire        s_count_ready,
    input  wire [22:0] s_count_data,
    input  wire        s_cmd_valid,
    output wire        s_cmd_ready,
    input  wire [73:0] s_cmd_data,
    input  wire        wr_full,
    output wire [ 1:0] window_index,
    output wire        fault,
    output wire        in_range,
    output wire        settings_stale,
    output wire [ 7:0] selftest_count,
    output wire        m_wr_valid,
    output wire [31:0] m_wr_data
);

  `include "vox_fmon_defs.vh"

  localparam integer TAG_WIDTH = EVT_TAG_MSB - EVT_TAG_LSB + 1;
  localparam integer VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam [COUNT_WIDTH-1:0] RESET_LOW = LOW_LIMIT[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] RESET_HIGH = HIGH_LIMIT[COUNT_WIDTH-1:0];
  localparam [WINDOW_WIDTH-1:0] RESET_WINDOW = WINDOW[WINDOW_WIDTH-1:0];
  localparam [WINDOW_WIDTH-1:0] WINDOW_ONE = 1;
  localparam [TIMEOUT_WIDTH-1:0] TIMEOUT_ONE = 1;
  localparam [TIMEOUT_WIDTH-1:0] TIMEOUT_LOAD = RESP_TIMEOUT[TIMEOUT_WIDTH-1:0] - TIMEOUT_ONE;
  localparam [VALUE_WIDTH-1:0] LOSS_VALUE = RESP_TIMEOUT[VALUE_WIDTH-1:0];
  localparam [TAG_WIDTH-1:0] ZERO_TAG = 0;
  localparam [VALUE_WIDTH-1:0] ZERO_VALUE = 0;
  localparam [TAG_WIDTH-1:0] CLEAR_TAG = CFG_CLEAR[TAG_WIDTH-1:0];
  localparam [WINDOW_INDEX_WIDTH-1:0] INDEX_ZERO = 0;
  // The settings rules, as cfg_ctrl applies them before it sends a set.
  localparam integer WINDOW_MIN = RESP_TIMEOUT + WINDOW_MARGIN;
  localparam integer WINDOW_MAX_BY_COUNT = (COUNT_MAX_INT - 1) / SYS_PER_REF;
  localparam integer WINDOW_MAX = (WINDOW_MAX_BY_COUNT < (1 << WINDOW_WIDTH) - 1) ?
      WINDOW_MAX_BY_COUNT : (1 << WINDOW_WIDTH) - 1;
  localparam [WINDOW_WIDTH-1:0] WINDOW_MIN_VALUE = WINDOW_MIN[WINDOW_WIDTH-1:0];
  localparam [WINDOW_WIDTH-1:0] WINDOW_MAX_VALUE = WINDOW_MAX[WINDOW_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] LIMIT_ZERO = 0;
  localparam [PERIOD_WIDTH-1:0] RESET_PERIOD = SELFTEST_PERIOD[PERIOD_WIDTH-1:0];
  localparam [PERIOD_WIDTH-1:0] PERIOD_ZERO = 0;
  localparam [PERIOD_WIDTH-1:0] PERIOD_ONE = 1;
  localparam [SELFTEST_COUNT_WIDTH-1:0] SELFTEST_COUNT_ONE = 1;

  // The unit relies on these ranges; the top level checks them too, this
  // keeps the unit safe when instanced alone.
  generate
    if (RESP_TIMEOUT < MIN_RESP_TIMEOUT || RESP_TIMEOUT > MAX_RESP_TIMEOUT) begin : g_bad_timeout
      vox_fmon_param_error_resp_timeout_must_be_8_to_255 u_param_error ();
    end
    if (WINDOW < RESP_TIMEOUT + WINDOW_MARGIN || WINDOW > (1 << WINDOW_WIDTH) - 1)
    begin : g_bad_window
      vox_fmon_param_error_window_must_be_resp_timeout_plus_8_to_65535 u_param_error ();
    end
    if (SYS_PER_REF < 1 || SYS_PER_REF > (1 << WINDOW_WIDTH) - 1) begin : g_bad_ratio
      vox_fmon_param_error_sys_per_ref_must_be_1_to_65535 u_param_error ();
    end
    if (LOW_LIMIT < 1 || LOW_LIMIT >= HIGH_LIMIT || HIGH_LIMIT > COUNT_MAX_INT - 1)
    begin : g_bad_limits
      vox_fmon_param_error_limits_must_be_1_le_low_lt_high_le_1048574 u_param_error ();
    end
    if (SELFTEST_PERIOD < 0 || SELFTEST_PERIOD > (1 << PERIOD_WIDTH) - 1) begin : g_bad_period
      vox_fmon_param_error_selftest_period_must_be_0_to_65535 u_param_error ();
    end
  endgenerate

  // ------------------------------------------------------------ state
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [WINDOW_WIDTH-1:0] window_count_reg;
  reg [WINDOW_INDEX_WIDTH-1:0] index_reg;
  reg [TIMEOUT_WIDTH-1:0] wait_count_reg;
  reg [COUNT_WIDTH-1:0] active_low_reg;
  reg [COUNT_WIDTH-1:0] active_high_reg;
  reg [WINDOW_WIDTH-1:0] active_window_reg;
  reg [PERIOD_WIDTH-1:0] active_period_reg;
  // Judged windows since the last self-test, for the periodic one.
  reg [PERIOD_WIDTH-1:0] period_count_reg;
  reg [COUNT_WIDTH-1:0] judged_low_reg;
  reg [COUNT_WIDTH-1:0] judged_high_reg;
  // partial: the running window began before rst_ref released; awaited
  // partial: the window whose count is awaited did.
  reg partial_reg;
  reg awaited_partial_reg;
  // answered: the count awaited since the last boundary has been accepted;
  // chained: the window before the awaited one was answered too.
  reg answered_reg;
  reg awaited_chained_reg;
  reg [COUNT_WIDTH-1:0] count_reg;
  reg [COUNT_WIDTH-1:0] judged_count_reg;
  reg fault_reg;
  reg in_range_reg;
  reg armed_reg;
  // The judgement of the window under self-test, for the expected values.
  reg judged_below_reg;
  reg judged_above_reg;
  reg [SELFTEST_COUNT_WIDTH-1:0] selftest_gray_reg;
  reg stale_reg;
  reg lost_reg;

  // ------------------------------------------------------------ window
  wire boundary = (window_count_reg == {WINDOW_WIDTH{1'b0}});

  // ------------------------------------------------------------ commands
  wire [1:0] cmd_code = s_cmd_data[CMD_CODE_LSB+:2];
  wire [COUNT_WIDTH-1:0] cmd_low = s_cmd_data[CMD_LOW_LSB+:COUNT_WIDTH];
  wire [COUNT_WIDTH-1:0] cmd_high = s_cmd_data[CMD_HIGH_LSB+:COUNT_WIDTH];
  wire [WINDOW_WIDTH-1:0] cmd_window = s_cmd_data[CMD_WINDOW_LSB+:WINDOW_WIDTH];
  wire [PERIOD_WIDTH-1:0] cmd_period = s_cmd_data[CMD_PERIOD_LSB+:PERIOD_WIDTH];
  wire in_run = (state_reg == VERDICT_RUN);
  // A set that breaks the settings rules (a power-up or upset word) is
  // taken and ignored: the active set stays and so does the stale flag, so
  // cfg_ctrl sends its own set again.
  wire cmd_window_not_above;

  // At a ratio that allows every 16-bit window the upper bound is no bound.
  generate
    if (WINDOW_MAX < (1 << WINDOW_WIDTH) - 1) begin : g_window_bound
      assign cmd_window_not_above = (cmd_window <= WINDOW_MAX_VALUE);
    end else begin : g_window_any
      assign cmd_window_not_above = 1'b1;
    end
  endgenerate

  wire cmd_set_legal = (cmd_low != LIMIT_ZERO) && (cmd_low < cmd_high) &&
      (cmd_high != COUNT_MAX) && (cmd_window >= WINDOW_MIN_VALUE) && cmd_window_not_above;

  // Settings wait for a boundary, so the window that starts there is the
  // first to run with them; CLEAR and SELFTEST are taken at once, but only in
  // RUN, where no verdict can come in the same cycle.
  assign s_cmd_ready = in_run && (cmd_code != CMD_SETTINGS || boundary);

  wire cmd_take = s_cmd_valid && s_cmd_ready;
  wire settings_take = cmd_take && (cmd_code == CMD_SETTINGS);
  wire settings_apply = settings_take && cmd_set_legal;
  wire clear_take = cmd_take && (cmd_code == CMD_CLEAR);
  wire selftest_take = cmd_take && (cmd_code == CMD_SELFTEST);

  // ------------------------------------------------------------ counts
  // Every count word is acknowledged; only one in WAIT whose window index
  // is the current one belongs to the window that just ended.
  assign s_count_ready = 1'b1;

  wire [COUNT_WIDTH-1:0] word_count = s_count_data[COUNT_WIDTH-1:0];
  wire [WINDOW_INDEX_WIDTH-1:0] word_index = s_count_data[COUNT_WORD_INDEX_LSB+:WINDOW_INDEX_WIDTH];
  wire word_complete = s_count_data[COUNT_WORD_COMPLETE_BIT];
  wire in_wait = (state_reg == VERDICT_WAIT);
  wire count_accept = in_wait && s_count_valid && (word_index == index_reg);
  // A count is judged only if the window before it was answered in time as
  // well: a clk_sys slow enough to miss boundaries cannot answer two windows
  // in a row (see the specification's no-aliasing argument).
  wire count_judged = word_complete && !awaited_partial_reg && awaited_chained_reg;
  wire timed_out = in_wait && !count_accept && (wait_count_reg == {TIMEOUT_WIDTH{1'b0}});

  // ------------------------------------------------------------ compare
  // One pair of comparators serves the verdict and the self-test, which
  // swaps their limits; the pair is a module of its own so that synthesis
  // keeps it whole and the self-test exercises the very gates that judge.
  wire in_selftest = (state_reg == VERDICT_SELFTEST);
  wire in_judge = (state_reg == VERDICT_JUDGE);
  wire [COUNT_WIDTH-1:0] compare_low = in_selftest ? judged_high_reg : judged_low_reg;
  wire [COUNT_WIDTH-1:0] compare_high = in_selftest ? judged_low_reg : judged_high_reg;
  wire count_below;
  wire count_above;

  vox_fmon_limit_compare #(
      .WIDTH(COUNT_WIDTH)
  ) u_limit_compare (
      .count     (count_reg),
      .limit_low (compare_low),
      .limit_high(compare_high),
      .below     (count_below),
      .above     (count_above)
  );

  wire count_outside = count_below || count_above;
  wire judge_out = in_judge && count_outside;

  // Each swapped compare against the value it must give, worked out without
  // the comparators under test: equality with the judged limits and the
  // window's own judgement. Strictly between the limits both must be true,
  // so a comparator stuck at "not below" or "not above" fails.
  wire count_at_low = (count_reg == judged_low_reg);
  wire count_at_high = (count_reg == judged_high_reg);
  wire expect_below = !(count_at_high || judged_above_reg);
  wire expect_above = !(count_at_low || judged_below_reg);
  wire selftest_wrong = (count_below != expect_below) || (count_above != expect_above);
  wire selftest_fail = in_selftest && selftest_wrong;

  // The periodic self-test is due on the SELFTEST_PERIOD-th judged window
  // since the last self-test of either kind.
  wire periodic_due = (active_period_reg != PERIOD_ZERO) &&
      (period_count_reg >= active_period_reg - PERIOD_ONE);
  wire selftest_next = armed_reg || periodic_due;
  // A state code outside the five is an upset: the monitor can no longer
  // vouch for its verdicts.
  wire state_illegal = (state_reg > VERDICT_SELFTEST);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      VERDICT_INIT: state_next = VERDICT_RUN;
      VERDICT_RUN: begin
        if (boundary) begin
          state_next = VERDICT_WAIT;
        end
      end
      VERDICT_WAIT: begin
        if (count_accept) begin
          state_next = count_judged ? VERDICT_JUDGE : VERDICT_RUN;
        end else if (timed_out) begin
          state_next = VERDICT_RUN;
        end
      end
      VERDICT_JUDGE: state_next = selftest_next ? VERDICT_SELFTEST : VERDICT_RUN;
      default: state_next = VERDICT_RUN;
    endcase
  end

  // ------------------------------------------------------------ records
  reg                   record_valid;
  reg [            3:0] record_type;
  reg [  TAG_WIDTH-1:0] record_tag;
  reg [VALUE_WIDTH-1:0] record_value;

  always @* begin
    record_valid = 1'b0;
    record_type  = EVT_RESTART;
    record_tag   = ZERO_TAG;
    record_value = ZERO_VALUE;
    if (state_reg == VERDICT_INIT) begin
      record_valid = 1'b1;
    end else if (clear_take) begin
      record_valid = 1'b1;
      if (in_range_reg) begin
        record_type  = EVT_CLEAR;
        record_value = judged_count_reg;
      end else begin
        record_type  = EVT_CFG_ERROR;
        record_tag   = CLEAR_TAG;
        record_value = CFG_ERR_CLEAR_REFUSED;
      end
    end else if (timed_out) begin
      record_valid = 1'b1;
      record_type  = EVT_LOSS;
      record_value = LOSS_VALUE;
    end else if (judge_out) begin
      record_valid = 1'b1;
      record_type  = count_below ? EVT_LOW : EVT_HIGH;
      record_value = count_reg;
    end else if (in_selftest) begin
      record_valid                   = 1'b1;
      record_type                    = EVT_SELFTEST;
      record_tag[SELFTEST_FAIL_BIT]  = selftest_wrong;
      record_tag[SELFTEST_BELOW_BIT] = count_below;
      record_tag[SELFTEST_ABOVE_BIT] = count_above;
      record_value                   = count_reg;
    end
  end

  // The FIFO cannot hold the verdict domain back: a record that finds it
  // full, or in its write-side reset (full reads 1 then), is dropped and
  // marks the next one written. INIT holds through rst_ref, but its RESTART
  // record belongs to the cycle after it.
  wire record_write = record_valid && !wr_full && !rst_ref;

  // ------------------------------------------------------------ self-test count
  reg [SELFTEST_COUNT_WIDTH-1:0] selftest_bin;
  reg [SELFTEST_COUNT_WIDTH-1:0] selftest_bin_next;
  reg [SELFTEST_COUNT_WIDTH-1:0] selftest_gray_next;
  integer bit_pos;

  always @* begin
    selftest_bin[SELFTEST_COUNT_WIDTH-1] = selftest_gray_reg[SELFTEST_COUNT_WIDTH-1];
    for (bit_pos = SELFTEST_COUNT_WIDTH - 2; bit_pos >= 0; bit_pos = bit_pos - 1) begin
      selftest_bin[bit_pos] = selftest_bin[bit_pos+1] ^ selftest_gray_reg[bit_pos];
    end
    selftest_bin_next  = selftest_bin + SELFTEST_COUNT_ONE;
    selftest_gray_next = selftest_bin_next ^ (selftest_bin_next >> 1);
  end

  // ------------------------------------------------------------ fault
  // Set wins over clear, though the two never meet: CLEAR is taken in RUN
  // only, and verdicts come in WAIT, JUDGE and SELFTEST.
  wire fault_set = timed_out || judge_out || selftest_fail || state_illegal;
  wire fault_clear = clear_take && in_range_reg;

  always @(posedge clk_ref) begin
    if (rst_ref) begin
      state_reg           <= VERDICT_INIT;
      window_count_reg    <= RESET_WINDOW - WINDOW_ONE;
      index_reg           <= INDEX_ZERO;
      wait_count_reg      <= TIMEOUT_LOAD;
      active_low_reg      <= RESET_LOW;
      active_high_reg     <= RESET_HIGH;
      active_window_reg   <= RESET_WINDOW;
      active_period_reg   <= RESET_PERIOD;
      period_count_reg    <= PERIOD_ZERO;
      judged_low_reg      <= RESET_LOW;
      judged_high_reg     <= RESET_HIGH;
      partial_reg         <= 1'b1;
      awaited_partial_reg <= 1'b1;
      answered_reg        <= 1'b0;
      awaited_chained_reg <= 1'b0;
      count_reg           <= {COUNT_WIDTH{1'b0}};
      judged_count_reg    <= {COUNT_WIDTH{1'b0}};
      // Fail-safe: no fault-free output without a judged in-range window
      // and an accepted CLEAR since this reset.
      fault_reg           <= 1'b1;
      in_range_reg        <= 1'b0;
      armed_reg           <= 1'b0;
      judged_below_reg    <= 1'b0;
      judged_above_reg    <= 1'b0;
      selftest_gray_reg   <= {SELFTEST_COUNT_WIDTH{1'b0}};
      stale_reg           <= 1'b1;
      lost_reg            <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (boundary) begin
        // Next Gray code: 00, 01, 11, 10.
        index_reg           <= {index_reg[0], ~index_reg[1]};
        judged_low_reg      <= active_low_reg;
        judged_high_reg     <= active_high_reg;
        awaited_partial_reg <= partial_reg;
        partial_reg         <= 1'b0;
        awaited_chained_reg <= answered_reg;
        answered_reg        <= 1'b0;
        wait_count_reg      <= TIMEOUT_LOAD;
        if (settings_apply) begin
          window_count_reg  <= cmd_window - WINDOW_ONE;
          active_low_reg    <= cmd_low;
          active_high_reg   <= cmd_high;
          active_window_reg <= cmd_window;
          active_period_reg <= cmd_period;
          stale_reg         <= 1'b0;
        end else begin
          window_count_reg <= active_window_reg - WINDOW_ONE;
        end
      end else begin
        window_count_reg <= window_count_reg - WINDOW_ONE;
        if (in_wait) begin
          wait_count_reg <= wait_count_reg - TIMEOUT_ONE;
        end
      end
      if (count_accept) begin
        count_reg    <= word_count;
        answered_reg <= 1'b1;
      end
      if (in_judge) begin
        judged_count_reg <= count_reg;
        in_range_reg     <= !count_outside;
        judged_below_reg <= count_below;
        judged_above_reg <= count_above;
        if (selftest_next) begin
          period_count_reg <= PERIOD_ZERO;
        end else if (active_period_reg != PERIOD_ZERO) begin
          period_count_reg <= period_count_reg + PERIOD_ONE;
        end
      end else if (timed_out || selftest_fail || state_illegal) begin
        in_range_reg <= 1'b0;
      end
      if (selftest_take) begin
        armed_reg <= 1'b1;
      end else if (in_selftest) begin
        armed_reg <= 1'b0;
      end
      // Gray: one bit changes per self-test, so cfg_ctrl can synchronize it
      // bit by bit.
      if (in_selftest) begin
        selftest_gray_reg <= selftest_gray_next;
      end
      if (fault_set) begin
        fault_reg <= 1'b1;
      end else if (fault_clear) begin
        fault_reg <= 1'b0;
      end
      if (record_write) begin
        lost_reg <= 1'b0;
      end else if (record_valid) begin
        lost_reg <= 1'b1;
      end
    end
  end

  assign window_index   = index_reg;
  assign fault          = fault_reg;
  assign in_range       = in_range_reg;
  assign settings_stale = stale_reg;
  assign selftest_count = selftest_gray_reg;
  assign m_wr_valid     = record_write;
  assign m_wr_data      = {record_type, lost_reg, record_tag, record_value};

endmodule
