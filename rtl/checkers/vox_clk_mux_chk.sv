// Bound checker for vox_clk_mux: both effective enables never high; one
// grant at a time, each only with the other side seen off; kill and force
// only on a clock seen stopped; sel_done only with the selected side alone on.

module vox_clk_mux_chk (
    input logic clk_ref,
    input logic rst_ref,
    input logic sel,
    input logic sel_done,
    input logic en_eff0,
    input logic en_eff1,
    input logic grant0_reg,
    input logic grant1_reg,
    input logic off0,
    input logic off1,
    input logic on0,
    input logic on1,
    input logic stopped0_reg,
    input logic stopped1_reg,
    input logic kill0_reg,
    input logic kill1_reg,
    input logic force0_reg,
    input logic force1_reg
);

  bit seen_reset = 1'b0;
  // The clock-side flops are not reset: they start random and settle in the
  // first switch after rst_ref, so the enable checks start at its done.
  bit settled = 1'b0;

  always @(posedge clk_ref) begin
    if (rst_ref) seen_reset <= 1'b1;
    if (seen_reset && !rst_ref && sel_done) settled <= 1'b1;
  end

  // Break before make, checked at every change of either enable (after the
  // delta in which the flops of one edge settle) and at every clk_ref edge.
  always @(en_eff0 or en_eff1) begin
    #0;
    if (settled) begin
      assert (!(en_eff0 && en_eff1))
      else $error("clk_mux: both clock enables on");
    end
  end

  assert property (@(posedge clk_ref) disable iff (rst_ref || !settled) !(en_eff0 && en_eff1))
  else $error("clk_mux: both clock enables on at a clk_ref edge");

  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset)
      !(grant0_reg && grant1_reg))
  else $error("clk_mux: both sides granted");
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset) $rose(
      grant0_reg
  ) |-> $past(
      off1 && !sel
  ))
  else $error("clk_mux: side 0 granted before side 1 was seen off");
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset) $rose(
      grant1_reg
  ) |-> $past(
      off0 && sel
  ))
  else $error("clk_mux: side 1 granted before side 0 was seen off");

  // The escape acts only on a clock seen stopped.
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset) $rose(
      kill0_reg
  ) |-> $past(
      stopped0_reg && sel
  ))
  else $error("clk_mux: side 0 killed while its clock ran or while selected");
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset) $rose(
      kill1_reg
  ) |-> $past(
      stopped1_reg && !sel
  ))
  else $error("clk_mux: side 1 killed while its clock ran or while selected");
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset) $rose(
      force0_reg
  ) |-> $past(
      stopped0_reg && grant0_reg
  ))
  else $error("clk_mux: side 0 forced on without a stopped clock or a grant");
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset) $rose(
      force1_reg
  ) |-> $past(
      stopped1_reg && grant1_reg
  ))
  else $error("clk_mux: side 1 forced on without a stopped clock or a grant");
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset)
      !(kill0_reg && force0_reg) && !(kill1_reg && force1_reg))
  else $error("clk_mux: a side both killed and forced");

  // Done reports the select of the edge before, with its side on alone.
  assert property (@(posedge clk_ref) disable iff (rst_ref || !seen_reset) sel_done |-> ($past(
      sel
  ) ? $past(
      on1 && off0
  ) : $past(
      on0 && off1
  )))
  else $error("clk_mux: sel_done without the selected side alone on");

  // The reset values of the clk_ref flops.
  assert property (@(posedge clk_ref) seen_reset && $past(
      rst_ref
  ) |-> !sel_done && !grant0_reg && !grant1_reg && !kill0_reg && !kill1_reg && !force0_reg &&
      !force1_reg)
  else $error("clk_mux: clk_ref flops not cleared by rst_ref");

endmodule

bind vox_clk_mux vox_clk_mux_chk u_clk_mux_chk (.*);
