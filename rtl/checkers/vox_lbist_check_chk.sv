// Bound checker for vox_lbist_check: the cause is latched once per run, a
// pin flag rises only for a pin in the drive mask, the fail count equals
// the flags once the pipeline is empty, the kinds follow the flags.

module vox_lbist_check_chk #(
    parameter int N_BIDIR = 16
) (
    input logic                 clk_sys,
    input logic                 rst_sys,
    input logic                 run_start,
    input logic [          3:0] cause_reg,
    input logic [  N_BIDIR-1:0] fail_reg,
    input logic [  N_BIDIR-1:0] drive_mask,
    input logic [          8:0] fail_count,
    input logic                 check_idle,
    input logic [2*N_BIDIR-1:0] kinds
);

  bit seen_reset = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_sys) seen_reset <= 1'b1;
  end

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) $changed(
      cause_reg
  ) && !$past(
      rst_sys || run_start
  ) |-> $past(
      cause_reg
  ) == 4'd0)
  else $error("check: cause changed after it was latched");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) !$past(
      rst_sys || run_start
  ) |-> ((fail_reg & ~$past(
      fail_reg
  ) & ~$past(
      drive_mask
  )) == '0))
  else $error("check: a pin outside the drive mask flagged");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      check_idle |-> fail_count == 9'($countones(
      fail_reg
  )))
  else $error("check: fail count %0d, flags %0d", fail_count, $countones(fail_reg));

  for (genvar pin = 0; pin < N_BIDIR; pin++) begin : g_pin
    assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
        (kinds[2*pin+:2] != 2'd0) == fail_reg[pin])
    else $error("check: kind of pin %0d disagrees with its flag", pin);
  end

endmodule

bind vox_lbist_check vox_lbist_check_chk #(
    .N_BIDIR(N_BIDIR)
) u_check_chk (
    .*,
    .drive_mask(drive_mask)
);
