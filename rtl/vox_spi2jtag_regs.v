// Registers (TCK_HALF, TDO_SAMPLE_DLY, IRQ_MASK, FRAME_TIMEOUT, ERR_CLEAR),
// error flags and saturating counters, the status byte and the status block,
// irq, and the link record register with its lost flag.

module vox_spi2jtag_regs #(
    parameter [15:0] RESET_HALF       = 16'd16,
    parameter [15:0] RESET_SAMPLE_DLY = 16'd4,
    parameter [15:0] RESET_TIMEOUT    = 16'd1024
) (
    input  wire        clk_sys,
    input  wire        rst_sys,
    // Register access from taken frames
    input  wire        reg_we,
    input  wire [ 7:0] reg_addr,
    input  wire [31:0] reg_wdata,
    output wire [31:0] reg_rdata,
    // Frame errors and engine records
    input  wire        err_valid,
    input  wire [ 3:0] err_code,
    input  wire [ 7:0] err_op,
    input  wire [12:0] err_bits,
    input  wire        engine_rec_taken,
    // What the status shows
    input  wire [15:0] good_count,
    input  wire        read_seq,
    input  wire [ 5:0] pending_words,
    input  wire        pending_ackable,
    input  wire [ 5:0] cmd_level,
    input  wire [ 5:0] cmd_free,
    input  wire [ 5:0] tdo_level,
    input  wire [ 3:0] tap_state,
    input  wire        engine_idle,
    input  wire        engine_stalled,
    input  wire        engine_error,
    input  wire [ 4:0] status_sel,
    output wire [ 7:0] status_sel_byte,
    output wire [ 7:0] status_byte,
    // Settings
    output wire [15:0] tck_half,
    output wire [15:0] sample_dly,
    output wire [15:0] frame_timeout,
    output wire        engine_err_clear,
    output wire        irq,
    // Link records
    output wire        m_rec_valid,
    input  wire        m_rec_ready,
    output wire [31:0] m_rec_data
);

  `include "vox_spi2jtag_defs.vh"

  localparam [5:0] FREE_QUARTER = 6'd8;
  localparam [5:0] FREE_HALF = 6'd16;
  localparam [5:0] TDO_FEW = 6'd8;
  localparam [5:0] TDO_SOME = 6'd16;
  localparam [7:0] COUNT_ONE = 8'd1;
  localparam [S2J_BITS_WIDTH-1:0] REC_BITS_MAX = {1'b0, {S2J_REC_BITS_WIDTH{1'b1}}};
  localparam [S2J_IRQ_CAUSES-1:0] IRQ_MASK_RESET = {S2J_IRQ_CAUSES{1'b0}};

  reg [15:0] half_reg;
  reg [15:0] half_next;
  reg [15:0] sample_dly_reg;
  reg [15:0] sample_dly_next;
  reg [S2J_IRQ_CAUSES-1:0] irq_mask_reg;
  reg [S2J_IRQ_CAUSES-1:0] irq_mask_next;
  reg [15:0] timeout_reg;
  reg [15:0] timeout_next;
  reg [S2J_N_ERRORS-1:0] flags_reg;
  reg [S2J_N_ERRORS-1:0] flags_next;
  // The eight counters, counter i in bits [8i+7:8i].
  reg [8*S2J_N_ERRORS-1:0] count_reg;
  reg [8*S2J_N_ERRORS-1:0] count_next;
  reg irq_reg;
  reg [7:0] status_byte_reg;
  reg rec_valid_reg;
  reg rec_valid_next;
  reg [31:0] rec_data_reg;
  reg [31:0] rec_data_next;
  reg lost_reg;
  reg lost_next;

  wire clear_we = reg_we && (reg_addr == S2J_REG_ERR_CLEAR);
  wire [S2J_N_ERRORS-1:0] clear_bits = clear_we ? reg_wdata[S2J_N_ERRORS-1:0] : {S2J_N_ERRORS{1'b0}};

  // One-hot of the error that counts at this edge: a frame error by its
  // code, an engine record taken by the arbiter.
  reg [S2J_N_ERRORS-1:0] set_bits;
  integer error_index;

  always @(*) begin
    set_bits = {S2J_N_ERRORS{1'b0}};
    for (error_index = 0; error_index < S2J_N_ERRORS - 1; error_index = error_index + 1) begin
      if (err_valid && err_code == error_index[3:0] + 4'd1) begin
        set_bits[error_index] = 1'b1;
      end
    end
    set_bits[S2J_ENGINE_FLAG] = engine_rec_taken;
  end

  // A clear and a new error at one edge: the error counts after the clear.
  always @(*) begin
    flags_next = (flags_reg & ~clear_bits) | set_bits;
    count_next = count_reg;
    for (error_index = 0; error_index < S2J_N_ERRORS; error_index = error_index + 1) begin
      if (clear_bits[error_index]) begin
        count_next[8*error_index+:8] = {7'd0, set_bits[error_index]};
      end else if (set_bits[error_index] && count_reg[8*error_index+:8] != S2J_COUNT_MAX) begin
        count_next[8*error_index+:8] = count_reg[8*error_index+:8] + COUNT_ONE;
      end
    end
  end

  // ------------------------------------------------------------ link record
  wire rec_slot = !rec_valid_reg || m_rec_ready;
  wire [S2J_REC_BITS_WIDTH-1:0] rec_bits = (err_bits > REC_BITS_MAX) ?
      {S2J_REC_BITS_WIDTH{1'b1}} : err_bits[S2J_REC_BITS_WIDTH-1:0];

  always @(*) begin
    rec_valid_next = rec_valid_reg && !m_rec_ready;
    rec_data_next = rec_data_reg;
    lost_next = lost_reg;
    if (err_valid) begin
      if (rec_slot) begin
        rec_valid_next = 1'b1;
        rec_data_next = {S2J_EVT_LINK, lost_reg, 3'b000, err_code, err_op, rec_bits};
        lost_next = 1'b0;
      end else begin
        lost_next = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- status
  wire err_any = |flags_reg;
  wire [5:0] tdo_avail = tdo_level - (pending_ackable ? pending_words : 6'd0);
  wire [S2J_IRQ_CAUSES-1:0] irq_causes = {
    err_any, engine_idle && (cmd_level == 6'd0), tdo_level != 6'd0
  };
  reg [1:0] free_code;
  reg [1:0] avail_code;

  always @(*) begin
    if (cmd_free < FREE_QUARTER) begin
      free_code = 2'd0;
    end else if (cmd_free < FREE_HALF) begin
      free_code = 2'd1;
    end else if (cmd_free < S2J_FIFO_FULL_LEVEL) begin
      free_code = 2'd2;
    end else begin
      free_code = 2'd3;
    end
    if (tdo_avail == 6'd0) begin
      avail_code = 2'd0;
    end else if (tdo_avail < TDO_FEW) begin
      avail_code = 2'd1;
    end else if (tdo_avail < TDO_SOME) begin
      avail_code = 2'd2;
    end else begin
      avail_code = 2'd3;
    end
  end

  wire [7:0] status_byte_next = {good_count[1:0], read_seq, err_any, free_code, avail_code};

  reg  [7:0] block_byte;

  always @(*) begin
    case (status_sel)
      5'd1: block_byte = {2'b00, cmd_level};
      5'd2: block_byte = {2'b00, tdo_level};
      5'd3: block_byte = {pending_ackable, 1'b0, pending_words};
      5'd4: block_byte = {tap_state, engine_idle, engine_stalled, engine_error, 1'b0};
      5'd5: block_byte = flags_reg;
      5'd6: block_byte = count_reg[7:0];
      5'd7: block_byte = count_reg[15:8];
      5'd8: block_byte = count_reg[23:16];
      5'd9: block_byte = count_reg[31:24];
      5'd10: block_byte = count_reg[39:32];
      5'd11: block_byte = count_reg[47:40];
      5'd12: block_byte = count_reg[55:48];
      5'd13: block_byte = count_reg[63:56];
      5'd14: block_byte = good_count[15:8];
      5'd15: block_byte = good_count[7:0];
      5'd16: block_byte = {4'h0, irq_reg, irq_causes};
      default: block_byte = 8'h00;
    endcase
  end

  reg [31:0] read_value;

  always @(*) begin
    case (reg_addr)
      S2J_REG_TCK_HALF: read_value = {16'h0, half_reg};
      S2J_REG_TDO_SAMPLE_DLY: read_value = {16'h0, sample_dly_reg};
      S2J_REG_IRQ_MASK: read_value = {29'h0, irq_mask_reg};
      S2J_REG_FRAME_TIMEOUT: read_value = {16'h0, timeout_reg};
      default: read_value = 32'h0;
    endcase
  end

  // -------------------------------------------------------------- registers
  always @(*) begin
    half_next = half_reg;
    sample_dly_next = sample_dly_reg;
    irq_mask_next = irq_mask_reg;
    timeout_next = timeout_reg;
    if (reg_we) begin
      case (reg_addr)
        S2J_REG_TCK_HALF: half_next = reg_wdata[15:0];
        S2J_REG_TDO_SAMPLE_DLY: sample_dly_next = reg_wdata[15:0];
        S2J_REG_IRQ_MASK: irq_mask_next = reg_wdata[S2J_IRQ_CAUSES-1:0];
        S2J_REG_FRAME_TIMEOUT: timeout_next = reg_wdata[15:0];
        default: ;
      endcase
    end
  end

  wire irq_next = |(irq_causes & irq_mask_reg);

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      half_reg <= RESET_HALF;
      sample_dly_reg <= RESET_SAMPLE_DLY;
      irq_mask_reg <= IRQ_MASK_RESET;
      timeout_reg <= RESET_TIMEOUT;
      flags_reg <= {S2J_N_ERRORS{1'b0}};
      count_reg <= {8 * S2J_N_ERRORS{1'b0}};
      irq_reg <= 1'b0;
      status_byte_reg <= 8'h00;
      rec_valid_reg <= 1'b0;
      rec_data_reg <= 32'h0;
      lost_reg <= 1'b0;
    end else begin
      half_reg <= half_next;
      sample_dly_reg <= sample_dly_next;
      irq_mask_reg <= irq_mask_next;
      timeout_reg <= timeout_next;
      flags_reg <= flags_next;
      count_reg <= count_next;
      irq_reg <= irq_next;
      status_byte_reg <= status_byte_next;
      rec_valid_reg <= rec_valid_next;
      rec_data_reg <= rec_data_next;
      lost_reg <= lost_next;
    end
  end

  assign reg_rdata = read_value;
  assign status_sel_byte = block_byte;
  assign status_byte = status_byte_reg;
  assign tck_half = half_reg;
  assign sample_dly = sample_dly_reg;
  assign frame_timeout = timeout_reg;
  assign engine_err_clear = clear_we && reg_wdata[S2J_ENGINE_FLAG];
  assign irq = irq_reg;
  assign m_rec_valid = rec_valid_reg;
  assign m_rec_data = rec_data_reg;

endmodule
