// Bound checker for vox_lbist_seq: the s_cmd stream rule, the hand-back
// request only with the engine idle in Test-Logic-Reset, busy and done
// exclusive, a run started only from idle.

module vox_lbist_seq_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        s_cmd_valid,
    input logic        s_cmd_ready,
    input logic [31:0] s_cmd_data,
    input logic        own_req,
    input logic        eng_idle,
    input logic [ 3:0] eng_tap_state,
    input logic        check_idle,
    input logic        busy,
    input logic        done,
    input logic        run_start,
    input logic [ 4:0] state_reg
);

  bit seen_reset = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_sys) seen_reset <= 1'b1;
  end

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      s_cmd_valid && !s_cmd_ready |=> s_cmd_valid && $stable(
      s_cmd_data
  ))
  else $error("seq: s_cmd word withdrawn or changed before it was taken");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) $fell(
      own_req
  ) |-> $past(
      eng_idle && check_idle && eng_tap_state == 4'hF
  ))
  else $error("seq: TAP given back outside Test-Logic-Reset or with the engine busy");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) !(busy && done))
  else $error("seq: busy and done together");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      run_start |-> state_reg == 5'd0 && !busy)
  else $error("seq: a run started while one was in progress");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) busy || !own_req)
  else $error("seq: TAP requested outside a run");

endmodule

bind vox_lbist_seq vox_lbist_seq_chk u_seq_chk (.*);
