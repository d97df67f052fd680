// Bound checker for vox_spi2jtag_frame: a frame ends taken or in error,
// never both; a taken WRITE_CMD commits no more words than were free; no
// held-back write beyond the count or the free space; an acknowledged pop
// takes no more words than wait; the pending read fits the FIFO; an error
// record carries the opcode byte exactly when its bits hold a whole one.

module vox_spi2jtag_frame_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        frame_good,
    input logic        frame_bad,
    input logic        timeout_trip,
    input logic        end_now,
    input logic        cmd_commit,
    input logic [ 5:0] cmd_commit_words,
    input logic [ 5:0] free_snap_reg,
    input logic [ 5:0] cmd_free,
    input logic        spec_we,
    input logic [ 4:0] spec_index,
    input logic [ 7:0] count_reg,
    input logic        tdo_pop,
    input logic [ 5:0] tdo_pop_words,
    input logic [ 5:0] tdo_level,
    input logic [ 5:0] pending_reg,
    input logic        ack_eff_reg,
    input logic        err_valid,
    input logic [12:0] err_bits,
    input logic [ 7:0] err_op,
    input logic        byte_done,
    input logic [ 9:0] byte_index,
    input logic [ 7:0] rx_byte
);

  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  a_one_outcome :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      !(frame_good && frame_bad) && !(timeout_trip && end_now))
  else $error("frame: a frame ended both taken and in error");

  a_one_error_event :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) err_valid |-> !frame_good)
  else $error("frame: error event at a taken frame's end");

  a_commit_fits :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      cmd_commit |-> cmd_commit_words <= free_snap_reg && free_snap_reg <= cmd_free &&
      count_reg <= 8'd32)
  else $error("frame: commit of %0d words with %0d free", cmd_commit_words, cmd_free);

  a_spec_write_fits :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      spec_we |-> {3'b000, spec_index} < count_reg && {1'b0, spec_index} < cmd_free)
  else $error("frame: held-back write %0d beyond the count or the free space", spec_index);

  a_pop_fits :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      tdo_pop |-> ack_eff_reg && tdo_pop_words == pending_reg && tdo_pop_words <= tdo_level)
  else $error("frame: pop of %0d words with %0d waiting", tdo_pop_words, tdo_level);

  a_pending_fits :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      pending_reg <= 6'd32 && pending_reg <= tdo_level)
  else $error("frame: pending read of %0d words with %0d waiting", pending_reg, tdo_level);

  // Reference opcode byte from the SPI target's side: the last byte 0 it
  // completed, or the one it completed at the edge before this one.
  logic [7:0] op_byte_seen;
  always @(posedge clk_sys) if (byte_done && byte_index == 10'd0) op_byte_seen <= rx_byte;
  wire [7:0] op_byte_ref = (byte_done && byte_index == 10'd0) ? rx_byte : op_byte_seen;

  a_record_op_bits :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      err_valid |-> err_op == ((err_bits >= 13'd8) ? op_byte_ref : 8'h00))
  else $error("frame: record of %0d bits with opcode field %02x", err_bits, err_op);

endmodule

bind vox_spi2jtag_frame vox_spi2jtag_frame_chk u_frame_chk (.*);
