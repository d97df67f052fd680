// Event FIFO: the TCK-side words (kind, lost, value) cross to clk_sys in the
// common 4-deep Gray FIFO, and the record is built on the read side, so a
// word corrupted at its write can only read as UPDATE_IR or TAP_RESET.

module vox_scan_evt_fifo (
    input  wire        tck,
    input  wire        clk_sys,
    input  wire        rst_sys,
    output wire        wr_rst,
    input  wire        s_wr_valid,
    input  wire [21:0] s_wr_data,
    output wire        wr_full,
    output wire        m_rd_valid,
    input  wire        m_rd_ready,
    output wire [31:0] m_rd_data
);

  `include "vox_scan_defs.vh"

  localparam integer FIFO_ADDR_WIDTH = 2;
  localparam [EVT_TAG_MSB-EVT_TAG_LSB:0] TCK_REC_TAG = 0;

  wire [EVT_TCK_WORD_WIDTH-1:0] rd_word;

  vox_async_fifo #(
      .WIDTH     (EVT_TCK_WORD_WIDTH),
      .ADDR_WIDTH(FIFO_ADDR_WIDTH)
  ) u_fifo (
      .wr_clk    (tck),
      .rd_clk    (clk_sys),
      .rd_rst    (rst_sys),
      .wr_rst    (wr_rst),
      .s_wr_valid(s_wr_valid),
      .s_wr_data (s_wr_data),
      .wr_full   (wr_full),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_data (rd_word)
  );

  // One bit picks between the two TCK-side types; no other type can appear.
  wire [3:0] rec_type = rd_word[EVT_TCK_KIND_BIT] ? EVT_TAP_RESET : EVT_UPDATE_IR;

  assign m_rd_data = {
    rec_type, rd_word[EVT_TCK_LOST_BIT], TCK_REC_TAG, rd_word[EVT_VALUE_MSB:EVT_VALUE_LSB]
  };

endmodule
