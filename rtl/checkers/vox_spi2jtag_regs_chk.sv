// Bound checker for vox_spi2jtag_regs: irq is the masked causes one edge
// later, counters never wrap, flags stay set until cleared, the link record
// register holds its record until taken.

module vox_spi2jtag_regs_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic [ 2:0] irq_causes,
    input logic [ 2:0] irq_mask_reg,
    input logic        irq,
    input logic [ 7:0] flags_reg,
    input logic [ 7:0] clear_bits,
    input logic [63:0] count_reg,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [31:0] m_rec_data
);

  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  a_irq :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) 1'b1 |=> irq == |($past(
      irq_causes
  ) & $past(
      irq_mask_reg
  )))
  else $error("regs: irq is not the masked causes of the edge before");

  a_flags_sticky :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) 1'b1 |=> ((($past(
      flags_reg
  ) & ~$past(
      clear_bits
  )) & ~flags_reg) == 8'h00))
  else $error("regs: an error flag dropped without ERR_CLEAR");

  for (genvar counter_index = 0; counter_index < 8; counter_index++) begin : g_count
    a_no_wrap :
    assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
        count_reg[8*counter_index+:8] == 8'hFF && !clear_bits[counter_index] |=>
        count_reg[8*counter_index+:8] == 8'hFF)
    else $error("regs: counter %0d wrapped", counter_index);
  end

  a_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("regs: link record changed or dropped before it was taken");

endmodule

bind vox_spi2jtag_regs vox_spi2jtag_regs_chk u_regs_chk (.*);
