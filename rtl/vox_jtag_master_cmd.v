// vox_jtag_master command unit: the one-word input register, decode and
// checks, the error record register, the command sequencer with its MOVE
// planning, the SHIFT data register and the plan state.

module vox_jtag_master_cmd #(
    parameter [3:0] ERR_EVT_TYPE = 4'h1
) (
    input  wire        clk_sys,
    input  wire        rst_sys,
    // Command and data words
    input  wire        s_cmd_valid,
    output wire        s_cmd_ready,
    input  wire [31:0] s_cmd_data,
    // Error records
    output wire        m_err_valid,
    input  wire        m_err_ready,
    output wire [31:0] m_err_data,
    input  wire        err_clear,
    output wire        status_error,
    // The next bit, to the TCK unit
    output wire        bit_ready,
    output wire        bit_tms,
    output wire        bit_tdi,
    output wire        bit_trst_n,
    output wire        bit_capture,
    output wire        bit_last,
    // From the TCK and TDO units
    input  wire        period_start,
    input  wire        tck_stopped,
    input  wire        tdo_room,
    // Sequencer view for the status and the checker
    output wire        cmd_idle,
    output wire        cmd_run
);

  `include "vox_jtag_master_defs.vh"

  localparam [1:0] SEQ_IDLE = 2'd0;
  localparam [1:0] SEQ_PLAN = 2'd1;
  localparam [1:0] SEQ_RUN = 2'd2;
  localparam [1:0] SEQ_WAIT = 2'd3;

  // What a RUN command sends; MOVE runs as a pattern once planned.
  localparam [1:0] KIND_PATTERN = 2'd0;
  localparam [1:0] KIND_SHIFT = 2'd1;
  localparam [1:0] KIND_RUNTEST = 2'd2;
  localparam [1:0] KIND_TRST = 2'd3;

  localparam integer DATA_LEFT_WIDTH = 12;

  reg                        accept_enable_reg;
  reg                        word_valid_reg;
  reg                        word_valid_next;
  reg  [               31:0] word_reg;
  reg  [               31:0] word_next;
  reg  [                1:0] seq_reg;
  reg  [                1:0] seq_next;
  reg  [                1:0] kind_reg;
  reg  [                1:0] kind_next;
  reg  [               15:0] count_reg;
  reg  [               15:0] count_next;
  // count_reg == 1: registered so that no 16-bit compare sits in the
  // period-start path.
  reg                        last_reg;
  reg                        last_next;
  reg  [               15:0] pattern_reg;
  reg  [               15:0] pattern_next;
  reg                        tdi_level_reg;
  reg                        tdi_level_next;
  reg                        exit_reg;
  reg                        exit_next;
  reg                        capture_reg;
  reg                        capture_next;
  reg  [                3:0] target_reg;
  reg  [                3:0] target_next;
  reg  [               31:0] data_reg;
  reg  [               31:0] data_next;
  reg                        data_valid_reg;
  reg                        data_valid_next;
  reg  [                4:0] data_pos_reg;
  reg  [                4:0] data_pos_next;
  reg  [DATA_LEFT_WIDTH-1:0] data_left_reg;
  reg  [DATA_LEFT_WIDTH-1:0] data_left_next;
  reg  [                3:0] plan_reg;
  reg  [                3:0] plan_next;
  reg                        err_valid_reg;
  reg                        err_valid_next;
  reg  [               31:0] err_data_reg;
  reg  [               31:0] err_data_next;
  reg                        error_flag_reg;
  reg                        error_flag_next;

  // Decode of the word in the input register.
  wire [                3:0] word_op;
  wire [               15:0] word_len;
  wire [                4:0] word_tms_count;
  wire [                3:0] word_target;
  reg                        op_known;
  reg  [               31:0] reserved_mask;
  reg                        length_zero;
  reg                        field_bad;
  reg  [                6:0] word_err_code;
  wire                       word_bad;
  wire                       target_stable;
  wire [DATA_LEFT_WIDTH-1:0] word_data_words;

  wire                       word_is_data;
  wire                       take_data;
  wire                       take_cmd;
  wire                       word_take;
  wire                       cmd_handshake;
  wire [                2:0] path_len;
  wire [                6:0] path_tms;
  wire [                3:0] plan_after_bit;
  wire                       bit_is_shift;

  assign word_op = word_reg[JM_OP_MSB:JM_OP_LSB];
  assign word_len = word_reg[JM_LEN_MSB:0];
  assign word_tms_count = word_reg[JM_TMS_COUNT_MSB:JM_TMS_COUNT_LSB];
  assign word_target = word_reg[JM_TARGET_MSB:0];
  assign target_stable = (word_target == JM_TAP_RESET) || (word_target == JM_TAP_RUN_IDLE) ||
      (word_target == JM_TAP_SHIFT_DR) || (word_target == JM_TAP_SHIFT_IR) ||
      (word_target == JM_TAP_PAUSE_DR) || (word_target == JM_TAP_PAUSE_IR);
  // ceil(N / 32) data words follow a SHIFT of N bits.
  assign word_data_words = {1'b0, word_len[15:5]} + {{(DATA_LEFT_WIDTH - 1) {1'b0}}, |word_len[4:0]};

  always @(*) begin
    op_known      = 1'b1;
    reserved_mask = 32'h0000_0000;
    length_zero   = 1'b0;
    field_bad     = 1'b0;
    case (word_op)
      JM_OP_TMS: begin
        reserved_mask = JM_RSVD_TMS;
        length_zero   = (word_tms_count == 5'd0);
        field_bad     = (word_tms_count > JM_MAX_TMS_COUNT[4:0]);
      end
      JM_OP_MOVE: begin
        reserved_mask = JM_RSVD_MOVE;
        field_bad     = !target_stable;
      end
      JM_OP_SHIFT: begin
        reserved_mask = JM_RSVD_SHIFT;
        length_zero   = (word_len == 16'd0);
      end
      JM_OP_RUNTEST, JM_OP_TRST: begin
        reserved_mask = JM_RSVD_COUNT;
        length_zero   = (word_len == 16'd0);
      end
      JM_OP_WAIT: begin
        reserved_mask = JM_RSVD_WAIT;
        length_zero   = (word_len == 16'd0);
      end
      default: op_known = 1'b0;
    endcase
    if (!op_known) begin
      word_err_code = JM_ERR_UNKNOWN_OP;
    end else if (length_zero) begin
      word_err_code = JM_ERR_ZERO_LENGTH;
    end else if (field_bad || |(word_reg & reserved_mask)) begin
      word_err_code = JM_ERR_BAD_FIELD;
    end else begin
      word_err_code = JM_ERR_NONE;
    end
  end

  assign word_bad = (word_err_code != JM_ERR_NONE);

  // A SHIFT's data words are counted from its length; only they go to the
  // data register, whatever they contain.
  assign word_is_data = (data_left_reg != {DATA_LEFT_WIDTH{1'b0}});
  assign take_data = word_valid_reg && word_is_data && !data_valid_reg;
  // A bad word waits while the record register is full, so no record is lost.
  assign take_cmd = word_valid_reg && !word_is_data && (seq_reg == SEQ_IDLE) &&
      (!word_bad || !err_valid_reg);
  assign word_take = take_data || take_cmd;
  assign s_cmd_ready = accept_enable_reg && (!word_valid_reg || word_take);
  assign cmd_handshake = s_cmd_valid && s_cmd_ready;

  vox_jtag_master_move u_move (
      .state   (plan_reg),
      .target  (target_reg),
      .path_len(path_len),
      .path_tms(path_tms)
  );

  vox_jtag_master_tap_next u_plan_next (
      .state     (plan_reg),
      .tms       (bit_tms),
      .state_next(plan_after_bit)
  );

  // The next bit.
  assign bit_is_shift = (kind_reg == KIND_SHIFT);
  assign bit_ready = (seq_reg == SEQ_RUN) &&
      (!bit_is_shift || (data_valid_reg && (!capture_reg || tdo_room)));
  assign bit_tms = (kind_reg == KIND_PATTERN) ? pattern_reg[0] :
      (kind_reg == KIND_SHIFT) ? (exit_reg && last_reg) : (kind_reg == KIND_TRST);
  assign bit_tdi = bit_is_shift ? data_reg[0] : tdi_level_reg;
  assign bit_trst_n = (kind_reg != KIND_TRST);
  assign bit_capture = bit_is_shift && capture_reg;
  assign bit_last = last_reg;

  always @(*) begin
    word_valid_next = word_valid_reg;
    word_next       = word_reg;
    seq_next        = seq_reg;
    kind_next       = kind_reg;
    count_next      = count_reg;
    last_next       = last_reg;
    pattern_next    = pattern_reg;
    tdi_level_next  = tdi_level_reg;
    exit_next       = exit_reg;
    capture_next    = capture_reg;
    target_next     = target_reg;
    data_next       = data_reg;
    data_valid_next = data_valid_reg;
    data_pos_next   = data_pos_reg;
    data_left_next  = data_left_reg;
    plan_next       = plan_reg;
    err_valid_next  = err_valid_reg;
    err_data_next   = err_data_reg;
    error_flag_next = error_flag_reg;

    // Input register: a word taken at this edge makes room for the next.
    if (cmd_handshake) begin
      word_valid_next = 1'b1;
      word_next       = s_cmd_data;
    end else if (word_take) begin
      word_valid_next = 1'b0;
    end

    // Error record register.
    if (err_valid_reg && m_err_ready) begin
      err_valid_next = 1'b0;
    end
    if (err_clear) begin
      error_flag_next = 1'b0;
    end

    case (seq_reg)
      SEQ_IDLE: begin
        if (take_cmd && word_bad) begin
          err_valid_next  = 1'b1;
          err_data_next   = {ERR_EVT_TYPE, 1'b0, word_err_code, word_op, word_len};
          error_flag_next = 1'b1;
        end else if (take_cmd) begin
          tdi_level_next = word_reg[JM_TDI_LEVEL_BIT];
          count_next     = word_len;
          last_next      = (word_len == 16'd1);
          case (word_op)
            JM_OP_TMS: begin
              seq_next     = SEQ_RUN;
              kind_next    = KIND_PATTERN;
              count_next   = {11'd0, word_tms_count};
              last_next    = (word_tms_count == 5'd1);
              pattern_next = word_len;
            end
            JM_OP_MOVE: begin
              seq_next    = SEQ_PLAN;
              target_next = word_target;
            end
            JM_OP_SHIFT: begin
              seq_next       = SEQ_RUN;
              kind_next      = KIND_SHIFT;
              tdi_level_next = tdi_level_reg;
              exit_next      = word_reg[JM_SHIFT_EXIT_BIT];
              capture_next   = word_reg[JM_SHIFT_CAPTURE_BIT];
              data_left_next = word_data_words;
              data_pos_next  = 5'd0;
            end
            JM_OP_RUNTEST: begin
              seq_next  = SEQ_RUN;
              kind_next = KIND_RUNTEST;
            end
            JM_OP_TRST: begin
              seq_next  = SEQ_RUN;
              kind_next = KIND_TRST;
            end
            default: begin
              // WAIT, the only other good opcode.
              seq_next       = SEQ_WAIT;
              tdi_level_next = tdi_level_reg;
            end
          endcase
        end
      end
      SEQ_PLAN: begin
        // The plan state is final here: no period starts outside RUN.
        if (path_len == 3'd0) begin
          seq_next = SEQ_IDLE;
        end else begin
          seq_next     = SEQ_RUN;
          kind_next    = KIND_PATTERN;
          count_next   = {13'd0, path_len};
          last_next    = (path_len == 3'd1);
          pattern_next = {9'd0, path_tms};
        end
      end
      SEQ_RUN: begin
        if (period_start) begin
          count_next   = count_reg - 16'd1;
          last_next    = (count_reg == 16'd2);
          pattern_next = {1'b0, pattern_reg[15:1]};
          if (last_reg) begin
            seq_next = SEQ_IDLE;
          end
        end
      end
      default: begin
        // WAIT counts the edges before which TCK was stopped.
        if (tck_stopped) begin
          count_next = count_reg - 16'd1;
          last_next  = (count_reg == 16'd2);
          if (last_reg) begin
            seq_next = SEQ_IDLE;
          end
        end
      end
    endcase

    // Data register: filled from the input register, emptied by the start
    // edge that takes its 32nd bit or the SHIFT's last bit.
    if (take_data) begin
      data_next       = word_reg;
      data_valid_next = 1'b1;
      data_left_next  = data_left_reg - {{(DATA_LEFT_WIDTH - 1) {1'b0}}, 1'b1};
    end else if (period_start && bit_is_shift) begin
      data_next     = {1'b0, data_reg[31:1]};
      data_pos_next = data_pos_reg + 5'd1;
      if ((data_pos_reg == JM_WORD_LAST_POS) || last_reg) begin
        data_valid_next = 1'b0;
        data_pos_next   = 5'd0;
      end
    end

    // Plan state: the TAP state after every period already started.
    if (period_start) begin
      plan_next = bit_trst_n ? plan_after_bit : JM_TAP_RESET;
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      accept_enable_reg <= 1'b0;
      word_valid_reg    <= 1'b0;
      word_reg          <= 32'd0;
      seq_reg           <= SEQ_IDLE;
      kind_reg          <= KIND_PATTERN;
      count_reg         <= 16'd0;
      last_reg          <= 1'b0;
      pattern_reg       <= 16'd0;
      tdi_level_reg     <= 1'b1;
      exit_reg          <= 1'b0;
      capture_reg       <= 1'b0;
      target_reg        <= JM_TAP_RESET;
      data_reg          <= 32'd0;
      data_valid_reg    <= 1'b0;
      data_pos_reg      <= 5'd0;
      data_left_reg     <= {DATA_LEFT_WIDTH{1'b0}};
      plan_reg          <= JM_TAP_RESET;
      err_valid_reg     <= 1'b0;
      err_data_reg      <= 32'd0;
      error_flag_reg    <= 1'b0;
    end else begin
      accept_enable_reg <= 1'b1;
      word_valid_reg    <= word_valid_next;
      word_reg          <= word_next;
      seq_reg           <= seq_next;
      kind_reg          <= kind_next;
      count_reg         <= count_next;
      last_reg          <= last_next;
      pattern_reg       <= pattern_next;
      tdi_level_reg     <= tdi_level_next;
      exit_reg          <= exit_next;
      capture_reg       <= capture_next;
      target_reg        <= target_next;
      data_reg          <= data_next;
      data_valid_reg    <= data_valid_next;
      data_pos_reg      <= data_pos_next;
      data_left_reg     <= data_left_next;
      plan_reg          <= plan_next;
      err_valid_reg     <= err_valid_next;
      err_data_reg      <= err_data_next;
      error_flag_reg    <= error_flag_next;
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_data = err_data_reg;
  assign status_error = error_flag_reg;
  assign cmd_idle = !word_valid_reg && (seq_reg == SEQ_IDLE);
  assign cmd_run = (seq_reg == SEQ_RUN);

endmodule
