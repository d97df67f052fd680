// vox_scan_cfg_ctrl unit test with 20 bidirectional pins (a second bank with
// only four pins present), a short reset threshold and nonzero reset safe values.

module tb_cfg_ctrl_n20;
  tb_cfg_ctrl #(
      .N_BIDIR      (20),
      .STALL_CYCLES (5000),
      .RESET_SAFE_O (20'h9_A5C3),
      .RESET_SAFE_OE(20'h6_3C5A)
  ) u_tb ();
endmodule
