// SPI target, oversampled in clk_sys: synchronizers, edge detect, receive and
// transmit shift registers, the MISO and output-enable flops, both CRC-8
// registers and the frame's bit counter. Modes 0 and 3: MOSI is taken at the
// rising SCLK edge, MISO moves at a falling edge that follows a rise.

module vox_spi2jtag_spi (
    input  wire        clk_sys,
    input  wire        rst_sys,
    // SPI pins
    input  wire        sclk,
    input  wire        cs_n,
    input  wire        mosi,
    output wire        miso,
    output wire        miso_oe,
    // Frame events: true in the cycle before the edge they act at
    output wire        start_now,
    output wire        end_now,
    // A byte completed at the last edge (pulse, flop) with its index
    output wire        byte_done,
    output wire [ 7:0] rx_byte,
    output wire [ 9:0] byte_index,
    // Frame state for the judgement (flops)
    output wire [12:0] bit_count,
    output wire        any_edge,
    output wire        crc_ok,
    output wire [ 7:0] tx_crc,
    // Bytes to send: the status byte at the start, then the next byte
    input  wire [ 7:0] status_byte,
    input  wire [ 7:0] tx_next
);

  `include "vox_spi2jtag_defs.vh"

  localparam [2:0] LAST_BIT_IN_BYTE = 3'd7;
  localparam [S2J_BITS_WIDTH-1:0] BITS_MAX = {S2J_BITS_WIDTH{1'b1}};
  localparam [S2J_BITS_WIDTH-1:0] BITS_ONE = 1;

  wire sclk_sync;
  wire cs_n_sync;
  wire mosi_sync;

  vox_sync_bit #(
      .STAGES(S2J_SYNC_STAGES)
  ) u_sync_sclk (
      .clk(clk_sys),
      .d  (sclk),
      .q  (sclk_sync)
  );

  vox_sync_bit #(
      .STAGES(S2J_SYNC_STAGES)
  ) u_sync_cs_n (
      .clk(clk_sys),
      .d  (cs_n),
      .q  (cs_n_sync)
  );

  vox_sync_bit #(
      .STAGES(S2J_SYNC_STAGES)
  ) u_sync_mosi (
      .clk(clk_sys),
      .d  (mosi),
      .q  (mosi_sync)
  );

  reg sclk_prev_reg;
  reg cs_n_prev_reg;
  reg in_frame_reg;
  reg in_frame_next;
  reg oe_reg;
  reg oe_next;
  reg [7:0] rx_shift_reg;
  reg [7:0] rx_shift_next;
  reg [7:0] tx_shift_reg;
  reg [7:0] tx_shift_next;
  reg [7:0] rx_crc_reg;
  reg [7:0] rx_crc_next;
  reg [7:0] tx_crc_reg;
  reg [7:0] tx_crc_next;
  reg [S2J_BITS_WIDTH-1:0] bit_count_reg;
  reg [S2J_BITS_WIDTH-1:0] bit_count_next;
  reg [2:0] bit_in_byte_reg;
  reg [2:0] bit_in_byte_next;
  reg had_rise_reg;
  reg had_rise_next;
  reg load_pending_reg;
  reg load_pending_next;
  reg any_edge_reg;
  reg any_edge_next;
  reg byte_done_reg;
  reg byte_done_next;
  reg [7:0] rx_byte_reg;
  reg [7:0] rx_byte_next;
  reg [S2J_BYTE_INDEX_WIDTH-1:0] byte_index_reg;
  reg [S2J_BYTE_INDEX_WIDTH-1:0] byte_index_next;

  // The previous cs_n is reset to low, so that a cs_n already low when
  // rst_sys ends opens no frame: the block waits for cs_n high first.
  assign start_now = cs_n_prev_reg && !cs_n_sync;
  assign end_now   = in_frame_reg && cs_n_sync;
  wire sclk_rise = in_frame_reg && !cs_n_sync && sclk_sync && !sclk_prev_reg;
  wire sclk_fall = in_frame_reg && !cs_n_sync && !sclk_sync && sclk_prev_reg;

  wire [7:0] rx_crc_step;
  wire [7:0] tx_crc_step;

  vox_spi2jtag_crc8 u_rx_crc (
      .crc_in (rx_crc_reg),
      .bit_in (mosi_sync),
      .crc_out(rx_crc_step)
  );

  // The transmit CRC takes the bit on the pin, the one the host samples.
  vox_spi2jtag_crc8 u_tx_crc (
      .crc_in (tx_crc_reg),
      .bit_in (tx_shift_reg[7]),
      .crc_out(tx_crc_step)
  );

  always @(*) begin
    in_frame_next = in_frame_reg;
    oe_next = oe_reg;
    rx_shift_next = rx_shift_reg;
    tx_shift_next = tx_shift_reg;
    rx_crc_next = rx_crc_reg;
    tx_crc_next = tx_crc_reg;
    bit_count_next = bit_count_reg;
    bit_in_byte_next = bit_in_byte_reg;
    had_rise_next = had_rise_reg;
    load_pending_next = load_pending_reg;
    any_edge_next = any_edge_reg;
    byte_done_next = 1'b0;
    rx_byte_next = rx_byte_reg;
    byte_index_next = byte_index_reg;
    if (start_now) begin
      in_frame_next = 1'b1;
      oe_next = 1'b1;
      tx_shift_next = status_byte;
      rx_crc_next = S2J_CRC_INIT;
      tx_crc_next = S2J_CRC_INIT;
      bit_count_next = {S2J_BITS_WIDTH{1'b0}};
      bit_in_byte_next = 3'd0;
      had_rise_next = 1'b0;
      load_pending_next = 1'b0;
      any_edge_next = 1'b0;
    end else if (end_now) begin
      in_frame_next = 1'b0;
      oe_next = 1'b0;
      tx_shift_next = 8'h00;
    end else if (sclk_rise) begin
      rx_shift_next = {rx_shift_reg[6:0], mosi_sync};
      rx_crc_next   = rx_crc_step;
      tx_crc_next   = tx_crc_step;
      if (bit_count_reg != BITS_MAX) begin
        bit_count_next = bit_count_reg + BITS_ONE;
      end
      bit_in_byte_next = bit_in_byte_reg + 3'd1;
      had_rise_next = 1'b1;
      any_edge_next = 1'b1;
      if (bit_in_byte_reg == LAST_BIT_IN_BYTE) begin
        byte_done_next = 1'b1;
        rx_byte_next = {rx_shift_reg[6:0], mosi_sync};
        byte_index_next = bit_count_reg[S2J_BITS_WIDTH-1:3];
        load_pending_next = 1'b1;
      end
    end else if (sclk_fall) begin
      any_edge_next = 1'b1;
      // In mode 3 the first fall comes before any rise and moves nothing.
      if (had_rise_reg) begin
        if (load_pending_reg) begin
          tx_shift_next = tx_next;
          load_pending_next = 1'b0;
        end else begin
          tx_shift_next = {tx_shift_reg[6:0], 1'b0};
        end
      end
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      sclk_prev_reg <= 1'b0;
      cs_n_prev_reg <= 1'b0;
      in_frame_reg <= 1'b0;
      oe_reg <= 1'b0;
      rx_shift_reg <= 8'h00;
      tx_shift_reg <= 8'h00;
      rx_crc_reg <= S2J_CRC_INIT;
      tx_crc_reg <= S2J_CRC_INIT;
      bit_count_reg <= {S2J_BITS_WIDTH{1'b0}};
      bit_in_byte_reg <= 3'd0;
      had_rise_reg <= 1'b0;
      load_pending_reg <= 1'b0;
      any_edge_reg <= 1'b0;
      byte_done_reg <= 1'b0;
      rx_byte_reg <= 8'h00;
      byte_index_reg <= {S2J_BYTE_INDEX_WIDTH{1'b0}};
    end else begin
      sclk_prev_reg <= sclk_sync;
      cs_n_prev_reg <= cs_n_sync;
      in_frame_reg <= in_frame_next;
      oe_reg <= oe_next;
      rx_shift_reg <= rx_shift_next;
      tx_shift_reg <= tx_shift_next;
      rx_crc_reg <= rx_crc_next;
      tx_crc_reg <= tx_crc_next;
      bit_count_reg <= bit_count_next;
      bit_in_byte_reg <= bit_in_byte_next;
      had_rise_reg <= had_rise_next;
      load_pending_reg <= load_pending_next;
      any_edge_reg <= any_edge_next;
      byte_done_reg <= byte_done_next;
      rx_byte_reg <= rx_byte_next;
      byte_index_reg <= byte_index_next;
    end
  end

  assign miso = tx_shift_reg[7];
  // The one gate on an output: the driver lets go as soon as the pin cs_n
  // rises, without waiting for the synchronizer.
  assign miso_oe = oe_reg && !cs_n;
  assign byte_done = byte_done_reg;
  assign rx_byte = rx_byte_reg;
  assign byte_index = byte_index_reg;
  assign bit_count = bit_count_reg;
  assign any_edge = any_edge_reg;
  assign crc_ok = rx_crc_reg == S2J_CRC_RESIDUE;
  assign tx_crc = tx_crc_reg;

endmodule
