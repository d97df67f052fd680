// Bound checker for vox_lbist_cfg_ctrl: the active set changes only whole,
// in a commit cycle and never during a run; START and ABORT only as
// accepted commands, ABORT only while a run is in progress (not at its done
// edge); the active settings stay legal.

module vox_lbist_cfg_ctrl_chk #(
    parameter int N_BIDIR = 16
) (
    input logic               clk_sys,
    input logic               rst_sys,
    input logic               busy,
    input logic               run_end,
    input logic               commit_en,
    input logic               command_en,
    input logic               start_cmd,
    input logic               abort_cmd,
    input logic [N_BIDIR-1:0] active_mask_reg,
    input logic [       15:0] active_half_reg,
    input logic [       15:0] active_dly_reg,
    input logic [        1:0] active_patset_reg
);

  bit seen_reset = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_sys) seen_reset <= 1'b1;
  end

  wire [N_BIDIR+33:0] active_set = {
    active_mask_reg, active_half_reg, active_dly_reg, active_patset_reg
  };

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) $changed(
      active_set
  ) && !$past(
      rst_sys
  ) |-> $past(
      commit_en && !busy
  ))
  else $error("cfg_ctrl: active set changed outside a commit or during a run");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      (start_cmd || abort_cmd) |-> command_en && !(start_cmd && abort_cmd))
  else $error("cfg_ctrl: START/ABORT strobe without an accepted command");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) start_cmd |-> !busy)
  else $error("cfg_ctrl: START accepted during a run");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      abort_cmd |-> busy && !run_end)
  else $error("cfg_ctrl: ABORT accepted with no run in progress or at the done edge");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      active_half_reg >= 16'd4 && active_dly_reg != 16'd0 && active_patset_reg != 2'd0)
  else $error("cfg_ctrl: illegal active setting");

endmodule

bind vox_lbist_cfg_ctrl vox_lbist_cfg_ctrl_chk #(.N_BIDIR(N_BIDIR)) u_cfg_ctrl_chk (.*);
