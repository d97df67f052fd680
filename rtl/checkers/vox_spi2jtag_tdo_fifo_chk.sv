// Bound checker for vox_spi2jtag_tdo_fifo: level 0 to 32, ready low when
// full, a pop never more than the level.

module vox_spi2jtag_tdo_fifo_chk (
    input logic       clk_sys,
    input logic       rst_sys,
    input logic       s_tdo_valid,
    input logic       s_tdo_ready,
    input logic       pop,
    input logic [5:0] pop_words,
    input logic [5:0] level
);

  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  a_level_range :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) level <= 6'd32)
  else $error("tdo_fifo: level %0d", level);

  a_full_not_ready :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      level == 6'd32 |-> !s_tdo_ready)
  else $error("tdo_fifo: ready while full");

  a_pop_fits :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) pop |-> pop_words <= level)
  else $error("tdo_fifo: pop of %0d words with %0d waiting", pop_words, level);

endmodule

bind vox_spi2jtag_tdo_fifo vox_spi2jtag_tdo_fifo_chk u_tdo_fifo_chk (.*);
