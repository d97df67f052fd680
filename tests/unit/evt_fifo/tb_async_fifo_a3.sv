// vox_async_fifo alone at WIDTH 8, ADDR_WIDTH 3 (8 entries), through the
// event FIFO testbench: a second parameter set of the common FIFO.

module tb_async_fifo_a3;
  tb_evt_fifo #(
      .SCAN_FIFO (1'b0),
      .WIDTH     (8),
      .ADDR_WIDTH(3)
  ) u_tb ();
endmodule
