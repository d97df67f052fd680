// Bound checker for vox_spi2jtag_spi: MISO moves only at a frame's start or
// end or at a falling SCLK edge that follows a rise; the bit counter counts
// the frame's rises; both CRC registers start each frame at 0xFF; a byte
// completes every eighth rise.

module vox_spi2jtag_spi_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        start_now,
    input logic        end_now,
    input logic        sclk_rise,
    input logic        sclk_fall,
    input logic        had_rise_reg,
    input logic        miso,
    input logic        byte_done,
    input logic [ 7:0] tx_shift_reg,
    input logic [ 7:0] rx_crc_reg,
    input logic [ 7:0] tx_crc_reg,
    input logic [12:0] bit_count_reg,
    input logic [ 2:0] bit_in_byte_reg,
    input logic        in_frame_reg
);

  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  a_miso_moves_at_fall :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      !start_now && !end_now && !(sclk_fall && had_rise_reg) |=> $stable(
      tx_shift_reg
  ))
  else $error("spi: MISO shift register changed with no falling SCLK edge after a rise");

  a_start_crc :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      start_now |=> rx_crc_reg == 8'hFF && tx_crc_reg == 8'hFF && bit_count_reg == 13'd0)
  else $error("spi: CRC registers or bit count not reset at the frame start");

  a_count_rises :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      !start_now && !sclk_rise |=> $stable(
      bit_count_reg
  ))
  else $error("spi: bit count changed without a rising SCLK edge");

  a_count_step :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      !start_now && sclk_rise && bit_count_reg != 13'h1FFF |=>
      bit_count_reg == $past(
      bit_count_reg
  ) + 13'd1)
  else $error("spi: bit count did not step on a rise");

  a_byte_every_eighth :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      byte_done |-> bit_in_byte_reg == 3'd0 && bit_count_reg[2:0] == 3'd0)
  else $error("spi: a byte completed off a byte boundary");

  a_edges_in_frame :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      (sclk_rise || sclk_fall) |-> in_frame_reg && !end_now)
  else $error("spi: an SCLK edge acted outside a frame");

endmodule

bind vox_spi2jtag_spi vox_spi2jtag_spi_chk u_spi_chk (.*);
