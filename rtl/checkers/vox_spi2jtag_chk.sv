// Bound checker for the vox_spi2jtag top level: miso_oe only while cs_n is
// low, the m_evt stream rules, reset values, and frames that are not taken
// moving no FIFO pointer and writing no register.

module vox_spi2jtag_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        cs_n,
    input logic        miso_oe,
    input logic        irq,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data,
    // Internal nets of the top level.
    input logic        err_valid,
    input logic        cmd_commit,
    input logic        tdo_pop,
    input logic        reg_we,
    input logic [ 5:0] cmd_level,
    input logic [ 5:0] tdo_level
);

  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  a_oe_only_cs_low :
  assert property (@(posedge clk_sys) miso_oe |-> !cs_n)
  else $error("spi2jtag: miso_oe high with cs_n high");

  // The gate drops miso_oe with the pin, between clk_sys edges too.
  always @(posedge cs_n) begin
    #0
    a_oe_drops_with_cs :
    assert (!miso_oe)
    else $error("spi2jtag: miso_oe still high after cs_n rose");
  end

  a_evt_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ))
  else $error("spi2jtag: m_evt record changed or dropped before it was taken");

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys |=> !m_evt_valid && !miso_oe && !irq)
  else $error("spi2jtag: output not at its reset value after rst_sys");

  a_error_changes_nothing :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      err_valid |-> !cmd_commit && !tdo_pop && !reg_we)
  else $error("spi2jtag: a frame error committed words, popped a read or wrote a register");

  a_levels_in_range :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      cmd_level <= 6'd32 && tdo_level <= 6'd32)
  else $error("spi2jtag: FIFO level out of range: cmd %0d tdo %0d", cmd_level, tdo_level);

endmodule

bind vox_spi2jtag vox_spi2jtag_chk u_spi2jtag_chk (.*);
