// Frame decoder: opcode, count, address and value, command word assembly,
// the expected length, the next MISO byte, the time-out, the end-of-frame
// judgement, the acknowledged-read state and the commit strobes. A frame is
// taken whole at its end or not at all.

module vox_spi2jtag_frame (
    input  wire        clk_sys,
    input  wire        rst_sys,
    // From the SPI target
    input  wire        start_now,
    input  wire        end_now,
    input  wire        byte_done,
    input  wire [ 7:0] rx_byte,
    input  wire [ 9:0] byte_index,
    input  wire [12:0] bit_count,
    input  wire        any_edge,
    input  wire        crc_ok,
    input  wire [ 7:0] tx_crc,
    output wire [ 7:0] tx_next,
    // Levels, as the FIFOs count them
    input  wire [ 5:0] cmd_free,
    input  wire [ 5:0] tdo_level,
    // Command FIFO: held-back writes and the commit
    output wire        spec_we,
    output wire [ 4:0] spec_index,
    output wire [31:0] spec_data,
    output wire        cmd_commit,
    output wire [ 5:0] cmd_commit_words,
    // TDO FIFO: look-ahead read and the acknowledged pop
    output wire [ 4:0] tdo_offset,
    input  wire [31:0] tdo_rdata,
    output wire        tdo_pop,
    output wire [ 5:0] tdo_pop_words,
    // Registers and status
    input  wire [15:0] frame_timeout,
    output wire        reg_we,
    output wire [ 7:0] reg_addr,
    output wire [31:0] reg_wdata,
    input  wire [31:0] reg_rdata,
    output wire [ 4:0] status_sel,
    input  wire [ 7:0] status_sel_byte,
    // Frame results
    output wire        err_valid,
    output wire [ 3:0] err_code,
    output wire [ 7:0] err_op,
    output wire [12:0] err_bits,
    output wire [15:0] good_count,
    output wire        read_seq,
    output wire [ 5:0] pending_words,
    output wire        pending_ackable
);

  `include "vox_spi2jtag_defs.vh"

  localparam integer LEN_WIDTH = S2J_BYTE_INDEX_WIDTH + 1;
  localparam integer IDX_WIDTH = S2J_BYTE_INDEX_WIDTH;

  localparam [1:0] FS_IDLE = 2'd0;
  localparam [1:0] FS_OPEN = 2'd1;
  localparam [1:0] FS_DEAD = 2'd2;

  localparam [IDX_WIDTH-1:0] INDEX_OP = 10'd0;
  localparam [IDX_WIDTH-1:0] INDEX_COUNT = 10'd1;
  // A command word's last byte is payload byte 3 of 4: index 5, 9, 13, ...
  localparam [1:0] WORD_LAST_LOW_BITS = 2'b01;
  localparam [7:0] REG_WRITE_LAST = S2J_REG_ERR_CLEAR;
  localparam [7:0] REG_READ_LAST = S2J_REG_FRAME_TIMEOUT;
  localparam [S2J_BITS_WIDTH-1:0] BITS_ONE_BYTE = 13'd8;
  localparam [15:0] TIMEOUT_OFF = 16'd0;
  localparam [15:0] COUNT16_ONE = 16'd1;
  localparam [7:0] COUNT8_ONE = 8'd1;
  localparam [LEN_WIDTH-1:0] LEN_ONE = 1;
  localparam [IDX_WIDTH-1:0] INDEX_ONE = 1;
  localparam [S2J_TIMEOUT_PRESCALE_WIDTH-1:0] PRESCALE_ONE = 1;
  localparam [15:0] TICK_MAX = 16'hFFFF;
  localparam [S2J_TIMEOUT_PRESCALE_WIDTH-1:0] PRESCALE_LAST = {S2J_TIMEOUT_PRESCALE_WIDTH{1'b1}};

  reg [1:0] fs_reg;
  reg [1:0] fs_next;
  reg [7:0] op_reg;
  reg [7:0] op_next;
  reg op_got_reg;
  reg op_got_next;
  reg op_known_reg;
  reg op_known_next;
  reg ack_eff_reg;
  reg ack_eff_next;
  reg [4:0] ack_offset_reg;
  reg [4:0] ack_offset_next;
  reg [5:0] free_snap_reg;
  reg [5:0] free_snap_next;
  reg [5:0] avail_snap_reg;
  reg [5:0] avail_snap_next;
  reg [7:0] count_reg;
  reg [7:0] count_next;
  reg len_known_reg;
  reg len_known_next;
  reg [LEN_WIDTH-1:0] len_reg;
  reg [LEN_WIDTH-1:0] len_next;
  reg full_err_reg;
  reg full_err_next;
  reg short_err_reg;
  reg short_err_next;
  reg addr_err_reg;
  reg addr_err_next;
  reg [31:0] word_shift_reg;
  reg [31:0] word_shift_next;
  reg [31:0] value_reg;
  reg [31:0] value_next;
  reg [7:0] word_count_reg;
  reg [7:0] word_count_next;
  reg prep_reg;
  reg [IDX_WIDTH-1:0] next_index_reg;
  reg [IDX_WIDTH-1:0] next_index_next;
  reg [7:0] tx_hold_reg;
  reg [7:0] tx_hold_next;
  reg [S2J_TIMEOUT_PRESCALE_WIDTH-1:0] prescale_reg;
  reg [S2J_TIMEOUT_PRESCALE_WIDTH-1:0] prescale_next;
  reg [15:0] tick_reg;
  reg [15:0] tick_next;
  // Acknowledged-read state, kept across frames.
  reg [5:0] pending_reg;
  reg [5:0] pending_next;
  reg last_ok_reg;
  reg last_ok_next;
  reg read_seq_reg;
  reg read_seq_next;
  reg [15:0] good_count_reg;
  reg [15:0] good_count_next;

  wire frame_open = fs_reg == FS_OPEN;
  wire process_byte = byte_done && frame_open;
  // The next MISO byte is prepared one edge after its byte's decode.
  wire prep_next = process_byte && !end_now;
  wire [6:0] opcode = op_reg[6:0];
  wire [6:0] rx_opcode = rx_byte[6:0];
  wire is_write_cmd = opcode == S2J_OP_WRITE_CMD;
  wire is_read_tdo = opcode == S2J_OP_READ_TDO;
  wire is_status = opcode == S2J_OP_STATUS;
  wire is_write_reg = opcode == S2J_OP_WRITE_REG;
  wire is_read_reg = opcode == S2J_OP_READ_REG;

  // The SPI target completes a byte at one edge and the decoder takes it at
  // the next, while bit_count already counts its last rise. A judgement or a
  // record formed at the edge that takes the opcode byte reads the byte from
  // rx_byte, so that its opcode and its bit count describe the same edge.
  wire op_byte_now = process_byte && (byte_index == INDEX_OP);
  wire rx_op_known = (rx_opcode == S2J_OP_NOP) || (rx_opcode == S2J_OP_WRITE_CMD) ||
      (rx_opcode == S2J_OP_READ_TDO) || (rx_opcode == S2J_OP_STATUS) ||
      (rx_opcode == S2J_OP_WRITE_REG) || (rx_opcode == S2J_OP_READ_REG);
  wire op_got_now = op_got_reg || op_byte_now;
  wire op_known_now = op_byte_now ? rx_op_known : op_known_reg;
  wire [7:0] op_now = op_byte_now ? rx_byte : op_reg;

  // The pending read can be acknowledged when the frame just before made it.
  wire ackable = last_ok_reg && (pending_reg != 6'd0);
  wire rx_ack = rx_byte[S2J_ACK_BIT] && ackable;
  wire [5:0] rx_ack_offset = rx_ack ? pending_reg : 6'd0;

  // --------------------------------------------------------------- judgement
  wire [LEN_WIDTH+2:0] len_bits = {len_reg, 3'b000};
  wire length_ok = len_known_reg && ({1'b0, bit_count} == len_bits);
  reg [3:0] end_code;

  always @(*) begin
    if (!any_edge) begin
      end_code = S2J_ERR_EMPTY;
    end else if (bit_count < BITS_ONE_BYTE) begin
      end_code = S2J_ERR_LENGTH;
    end else if (!op_known_now) begin
      end_code = S2J_ERR_BAD_OP;
    end else if (!length_ok) begin
      end_code = S2J_ERR_LENGTH;
    end else if (!crc_ok) begin
      end_code = S2J_ERR_CRC;
    end else if (addr_err_reg) begin
      end_code = S2J_ERR_BAD_OP;
    end else if (full_err_reg) begin
      end_code = S2J_ERR_CMD_FULL;
    end else if (short_err_reg) begin
      end_code = S2J_ERR_TDO_SHORT;
    end else begin
      end_code = S2J_ERR_NONE;
    end
  end

  wire frame_end = end_now && frame_open;
  wire frame_good = frame_end && (end_code == S2J_ERR_NONE);
  wire frame_bad = frame_end && (end_code != S2J_ERR_NONE);
  wire timeout_trip = frame_open && !end_now && (frame_timeout != TIMEOUT_OFF) &&
      (tick_reg == frame_timeout);

  // ------------------------------------------------------------ word writes
  wire word_byte = is_write_cmd && (byte_index >= S2J_PAYLOAD_FIRST) &&
      (byte_index[1:0] == WORD_LAST_LOW_BITS);
  wire word_in_count = word_count_reg < count_reg;
  assign spec_we = process_byte && word_byte && word_in_count && !full_err_reg;
  assign spec_index = word_count_reg[4:0];
  assign spec_data = {word_shift_reg[23:0], rx_byte};

  // -------------------------------------------------------- next MISO byte
  // Position in the payload: word [6:2], byte in the word [1:0]; a taken
  // READ_TDO has at most 32 words, so 7 bits hold every data byte's place.
  localparam [6:0] PAYLOAD_FIRST_LOW = S2J_PAYLOAD_FIRST[6:0];
  wire [6:0] data_index = next_index_reg[6:0] - PAYLOAD_FIRST_LOW;
  // Addresses wrap at 32, so the offset is taken modulo 32: P = 32 is 0.
  assign tdo_offset = ack_offset_reg + data_index[6:2];
  assign status_sel = next_index_reg[4:0];
  wire [LEN_WIDTH-1:0] next_index_wide = {1'b0, next_index_reg};
  wire next_is_crc = len_known_reg && (next_index_wide == len_reg - LEN_ONE);
  wire next_in_data = len_known_reg && (next_index_reg >= S2J_PAYLOAD_FIRST) &&
      (next_index_wide < len_reg - LEN_ONE);

  function automatic [7:0] word_byte_sel;
    input [31:0] word;
    input [1:0] position;
    begin
      case (position)
        2'd0: word_byte_sel = word[31:24];
        2'd1: word_byte_sel = word[23:16];
        2'd2: word_byte_sel = word[15:8];
        default: word_byte_sel = word[7:0];
      endcase
    end
  endfunction

  always @(*) begin
    tx_hold_next = tx_hold_reg;
    if (fs_reg == FS_DEAD) begin
      // A timed-out frame sends 0x00 from its next byte on.
      tx_hold_next = 8'h00;
    end else if (prep_reg) begin
      tx_hold_next = 8'h00;
      if (!frame_open) begin
        tx_hold_next = 8'h00;
      end else if (next_is_crc) begin
        tx_hold_next = tx_crc ^ S2J_CRC_XOROUT;
      end else if (is_write_cmd && next_index_reg == INDEX_COUNT) begin
        tx_hold_next = {2'b00, free_snap_reg};
      end else if (is_read_tdo && next_index_reg == INDEX_COUNT) begin
        tx_hold_next = {2'b00, avail_snap_reg};
      end else if (is_read_tdo && next_in_data && !short_err_reg) begin
        tx_hold_next = word_byte_sel(tdo_rdata, data_index[1:0]);
      end else if (is_status && next_index_reg >= INDEX_COUNT &&
                   next_index_reg <= S2J_STATUS_LAST) begin
        tx_hold_next = status_sel_byte;
      end else if (is_read_reg && next_in_data && !addr_err_reg) begin
        tx_hold_next = word_byte_sel(reg_rdata, data_index[1:0]);
      end
    end
  end

  // --------------------------------------------------------- frame state
  always @(*) begin
    fs_next = fs_reg;
    op_next = op_reg;
    op_got_next = op_got_reg;
    op_known_next = op_known_reg;
    ack_eff_next = ack_eff_reg;
    ack_offset_next = ack_offset_reg;
    free_snap_next = free_snap_reg;
    avail_snap_next = avail_snap_reg;
    count_next = count_reg;
    len_known_next = len_known_reg;
    len_next = len_reg;
    full_err_next = full_err_reg;
    short_err_next = short_err_reg;
    addr_err_next = addr_err_reg;
    word_shift_next = word_shift_reg;
    value_next = value_reg;
    word_count_next = word_count_reg;
    next_index_next = next_index_reg;
    prescale_next = prescale_reg;
    tick_next = tick_reg;
    pending_next = pending_reg;
    last_ok_next = last_ok_reg;
    read_seq_next = read_seq_reg;
    good_count_next = good_count_reg;

    if (start_now) begin
      fs_next = FS_OPEN;
      op_next = 8'h00;
      op_got_next = 1'b0;
      op_known_next = 1'b0;
      ack_eff_next = 1'b0;
      ack_offset_next = 5'd0;
      free_snap_next = 6'd0;
      avail_snap_next = 6'd0;
      count_next = 8'h00;
      len_known_next = 1'b0;
      len_next = {LEN_WIDTH{1'b0}};
      full_err_next = 1'b0;
      short_err_next = 1'b0;
      addr_err_next = 1'b0;
      word_shift_next = 32'h0;
      value_next = 32'h0;
      word_count_next = 8'h00;
      next_index_next = {IDX_WIDTH{1'b0}};
      prescale_next = {S2J_TIMEOUT_PRESCALE_WIDTH{1'b0}};
      tick_next = 16'd0;
    end else if (end_now) begin
      fs_next = FS_IDLE;
    end else if (timeout_trip) begin
      fs_next = FS_DEAD;
    end else if (frame_open) begin
      prescale_next = prescale_reg + PRESCALE_ONE;
      if (prescale_reg == PRESCALE_LAST && tick_reg != TICK_MAX) begin
        tick_next = tick_reg + COUNT16_ONE;
      end
    end

    if (process_byte && !end_now) begin
      next_index_next = byte_index + INDEX_ONE;
      if (byte_index == INDEX_OP) begin
        op_next = rx_byte;
        op_got_next = 1'b1;
        ack_eff_next = rx_ack;
        ack_offset_next = rx_ack_offset[4:0];
        free_snap_next = cmd_free;
        avail_snap_next = tdo_level - rx_ack_offset;
        op_known_next = rx_op_known;
        len_known_next = 1'b1;
        case (rx_opcode)
          S2J_OP_NOP: len_next = S2J_LEN_NOP;
          S2J_OP_STATUS: len_next = S2J_LEN_STATUS;
          S2J_OP_WRITE_REG, S2J_OP_READ_REG: len_next = S2J_LEN_REG;
          default: len_known_next = 1'b0;
        endcase
      end else if (byte_index == INDEX_COUNT) begin
        count_next = rx_byte;
        if (is_write_cmd || is_read_tdo) begin
          len_known_next = 1'b1;
          len_next = S2J_LEN_WORDS_BASE + {1'b0, rx_byte, 2'b00};
        end
        full_err_next = is_write_cmd && ({2'b00, free_snap_reg} < rx_byte);
        short_err_next = is_read_tdo && ({2'b00, avail_snap_reg} < rx_byte);
        addr_err_next = (is_write_reg && rx_byte > REG_WRITE_LAST) ||
            (is_read_reg && rx_byte > REG_READ_LAST);
      end else begin
        word_shift_next = {word_shift_reg[23:0], rx_byte};
        if (byte_index == S2J_REG_VALUE_LAST) begin
          value_next = {word_shift_reg[23:0], rx_byte};
        end
        if (word_byte && word_in_count) begin
          word_count_next = word_count_reg + COUNT8_ONE;
        end
      end
    end

    if (frame_good) begin
      // Every taken frame settles the pending read: popped if acknowledged,
      // dropped otherwise; a READ_TDO makes the next one.
      pending_next = is_read_tdo ? count_reg[5:0] : 6'd0;
      last_ok_next = 1'b1;
      read_seq_next = read_seq_reg ^ ack_eff_reg;
      good_count_next = good_count_reg + COUNT16_ONE;
    end else if (frame_bad || timeout_trip) begin
      last_ok_next = 1'b0;
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      fs_reg <= FS_IDLE;
      op_reg <= 8'h00;
      op_got_reg <= 1'b0;
      op_known_reg <= 1'b0;
      ack_eff_reg <= 1'b0;
      ack_offset_reg <= 5'd0;
      free_snap_reg <= 6'd0;
      avail_snap_reg <= 6'd0;
      count_reg <= 8'h00;
      len_known_reg <= 1'b0;
      len_reg <= {LEN_WIDTH{1'b0}};
      full_err_reg <= 1'b0;
      short_err_reg <= 1'b0;
      addr_err_reg <= 1'b0;
      word_shift_reg <= 32'h0;
      value_reg <= 32'h0;
      word_count_reg <= 8'h00;
      prep_reg <= 1'b0;
      next_index_reg <= {IDX_WIDTH{1'b0}};
      tx_hold_reg <= 8'h00;
      prescale_reg <= {S2J_TIMEOUT_PRESCALE_WIDTH{1'b0}};
      tick_reg <= 16'd0;
      pending_reg <= 6'd0;
      last_ok_reg <= 1'b0;
      read_seq_reg <= 1'b0;
      good_count_reg <= 16'd0;
    end else begin
      fs_reg <= fs_next;
      op_reg <= op_next;
      op_got_reg <= op_got_next;
      op_known_reg <= op_known_next;
      ack_eff_reg <= ack_eff_next;
      ack_offset_reg <= ack_offset_next;
      free_snap_reg <= free_snap_next;
      avail_snap_reg <= avail_snap_next;
      count_reg <= count_next;
      len_known_reg <= len_known_next;
      len_reg <= len_next;
      full_err_reg <= full_err_next;
      short_err_reg <= short_err_next;
      addr_err_reg <= addr_err_next;
      word_shift_reg <= word_shift_next;
      value_reg <= value_next;
      word_count_reg <= word_count_next;
      prep_reg <= prep_next;
      next_index_reg <= next_index_next;
      tx_hold_reg <= tx_hold_next;
      prescale_reg <= prescale_next;
      tick_reg <= tick_next;
      pending_reg <= pending_next;
      last_ok_reg <= last_ok_next;
      read_seq_reg <= read_seq_next;
      good_count_reg <= good_count_next;
    end
  end

  assign tx_next = tx_hold_reg;
  assign cmd_commit = frame_good && is_write_cmd;
  assign cmd_commit_words = count_reg[5:0];
  assign tdo_pop = frame_good && ack_eff_reg;
  assign tdo_pop_words = pending_reg;
  assign reg_we = frame_good && is_write_reg;
  assign reg_addr = count_reg;
  assign reg_wdata = value_reg;
  assign err_valid = frame_bad || timeout_trip;
  assign err_code = timeout_trip ? S2J_ERR_TIMEOUT : end_code;
  assign err_op = op_got_now ? op_now : 8'h00;
  assign err_bits = bit_count;
  assign good_count = good_count_reg;
  assign read_seq = read_seq_reg;
  assign pending_words = pending_reg;
  assign pending_ackable = ackable;

endmodule
