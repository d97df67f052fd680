// Bound checker for vox_scan_evt_fifo: every record read out is one of the
// two TCK-side types with tag 0, and carries the lost bit and value of the
// FIFO word it was built from.

module vox_scan_evt_fifo_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        m_rd_valid,
    input logic [31:0] m_rd_data,
    input logic [21:0] rd_word
);

  `include "vox_scan_defs.vh"

  wire [3:0] rec_type = m_rd_data[EVT_TYPE_MSB:EVT_TYPE_LSB];

  a_tck_type_only :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_rd_valid |->
      (rec_type == EVT_UPDATE_IR || rec_type == EVT_TAP_RESET))
  else $error("evt_fifo: record %h has a type the TCK side cannot make", m_rd_data);

  a_fields_from_word :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_rd_valid |->
      m_rd_data[EVT_TAG_MSB:EVT_TAG_LSB] == '0 &&
      m_rd_data[EVT_LOST_BIT] == rd_word[EVT_TCK_LOST_BIT] &&
      m_rd_data[EVT_VALUE_MSB:EVT_VALUE_LSB] == rd_word[EVT_VALUE_MSB:EVT_VALUE_LSB] &&
      (rec_type == EVT_TAP_RESET) == rd_word[EVT_TCK_KIND_BIT])
  else $error("evt_fifo: record %h not built from word %h", m_rd_data, rd_word);

endmodule

bind vox_scan_evt_fifo vox_scan_evt_fifo_chk u_evt_fifo_chk (.*);
