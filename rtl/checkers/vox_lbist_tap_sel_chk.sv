// Bound checker for vox_lbist_tap_sel: trst_n switched only while both are
// high, TMS/TDI only while the target's TCK is the engine's and low, the
// clock select only after the last switch completed, the external pins
// ignored from the take request until the hand-back completes.

module vox_lbist_tap_sel_chk (
    input logic       clk_sys,
    input logic       rst_sys,
    input logic [2:0] state_reg,
    input logic       clk_sel_reg,
    input logic       owned_reg,
    input logic       trst_sel_reg,
    input logic       ignore_reg,
    input logic       switch_done,
    input logic       both_trst_high,
    input logic       granted,
    input logic       eng_tck,
    input logic       eng_trst_n,
    input logic       tgt_tdo_oe,
    input logic       ext_tdo_oe
);

  bit seen_reset = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_sys) seen_reset <= 1'b1;
  end

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) $changed(
      trst_sel_reg
  ) && !$past(
      rst_sys
  ) |-> $past(
      both_trst_high
  ))
  else $error("tap_sel: trst_n source switched without both trst_n high");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) $changed(
      owned_reg
  ) && !$past(
      rst_sys
  ) |-> $past(
      clk_sel_reg && switch_done && !eng_tck
  ))
  else $error("tap_sel: TMS/TDI switched while the target's TCK was not the engine's, low");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) $changed(
      clk_sel_reg
  ) && !$past(
      rst_sys
  ) |-> $past(
      switch_done
  ))
  else $error("tap_sel: clock select changed before the last switch completed");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      granted |-> clk_sel_reg && owned_reg && trst_sel_reg && ignore_reg)
  else $error("tap_sel: granted without the whole TAP");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      ignore_reg |-> !ext_tdo_oe)
  else $error("tap_sel: ext_tdo_oe high while the external pins are ignored");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      (owned_reg || trst_sel_reg || clk_sel_reg) |-> ignore_reg)
  else $error("tap_sel: part of the TAP taken while the external pins are not ignored");

  assert property (@(posedge clk_sys) seen_reset && $past(
      rst_sys
  ) |-> state_reg == 3'd0 && !clk_sel_reg && !owned_reg && !trst_sel_reg && !ignore_reg)
  else $error("tap_sel: reset values");

endmodule

bind vox_lbist_tap_sel vox_lbist_tap_sel_chk u_tap_sel_chk (.*);
