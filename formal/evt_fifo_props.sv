// Proof harness for vox_scan_evt_fifo: every record read out is built from
// the FIFO word under it, as the specification's word format says; the word
// stream itself is proved by the vox_async_fifo harness bound inside.

module vox_scan_evt_fifo_props (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        m_rd_valid,
    input logic [31:0] m_rd_data,
    // internal: the word read out of the FIFO
    input logic [21:0] rd_word
);

  // Word: [21] kind (0 UPDATE_IR, 1 TAP_RESET), [20] lost, [19:0] value.
  // Record: [31:28] type 1 or 2, [27] lost, [26:20] tag 0, [19:0] value.
  wire [ 3:0] expected_type = rd_word[21] ? 4'h2 : 4'h1;
  wire [31:0] expected_record = {expected_type, rd_word[20], 7'd0, rd_word[19:0]};

  always_comb begin
    a_record_from_word : assert (!m_rd_valid || m_rd_data == expected_record);
  end

endmodule
