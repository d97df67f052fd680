// Bound checker for vox_spi2jtag_cmd_fifo: level 0 to 32, a commit never
// beyond the free space, held-back writes only into free places, and the
// engine's stream held until taken.

module vox_spi2jtag_cmd_fifo_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        spec_we,
    input logic [ 4:0] spec_index,
    input logic        commit,
    input logic [ 5:0] commit_words,
    input logic        m_cmd_valid,
    input logic        m_cmd_ready,
    input logic [31:0] m_cmd_data,
    input logic [ 5:0] level,
    input logic [ 5:0] free
);

  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  a_level_range :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) level <= 6'd32)
  else $error("cmd_fifo: level %0d", level);

  a_commit_fits :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      commit |-> commit_words <= free)
  else $error("cmd_fifo: commit of %0d words with %0d free", commit_words, free);

  a_write_free_place :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      spec_we |-> {1'b0, spec_index} < free)
  else $error("cmd_fifo: held-back write at offset %0d with %0d free", spec_index, free);

  a_stream_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_cmd_valid && !m_cmd_ready |=> m_cmd_valid && $stable(
      m_cmd_data
  ))
  else $error("cmd_fifo: command word changed or withdrawn before the engine took it");

endmodule

bind vox_spi2jtag_cmd_fifo vox_spi2jtag_cmd_fifo_chk u_cmd_fifo_chk (.*);
