// Bound checker for vox_lbist_seq: the s_cmd stream rule, the hand-back
// request only with the engine idle in Test-Logic-Reset, busy and done
// exclusive, a run started only from idle, END's MOVE only where no captured
// register can update on its way, the guard watch after the tracker left
// Test-Logic-Reset and through PATTERNS.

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
    input logic [ 4:0] state_reg,
    input logic        data_phase_reg,
    input logic        shift_safe,
    input logic        in_patterns,
    input logic        watch_guard
);

  `include "vox_jtag_master_defs.vh"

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
      eng_idle && check_idle && eng_tap_state == JM_TAP_RESET
  ))
  else $error("seq: TAP given back outside Test-Logic-Reset or with the engine busy");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) !(busy && done))
  else $error("seq: busy and done together");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      run_start |-> state_reg == 5'd0 && !busy)
  else $error("seq: a run started while one was in progress");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) busy || !own_req)
  else $error("seq: TAP requested outside a run");

  // A MOVE Test-Logic-Reset passes Update-xR unless the TAP is already in
  // Test-Logic-Reset (after a TRST or that MOVE) or the register holds the
  // final scan's safe vector: the previous command word must be one of these.
  wire cmd_taken = s_cmd_valid && s_cmd_ready && !data_phase_reg;
  wire word_is_move_tlr = (s_cmd_data[JM_OP_MSB:JM_OP_LSB] == JM_OP_MOVE) &&
      (s_cmd_data[JM_TARGET_MSB:0] == JM_TAP_RESET);
  wire word_is_trst = (s_cmd_data[JM_OP_MSB:JM_OP_LSB] == JM_OP_TRST);
  wire word_is_final_shift = (s_cmd_data[JM_OP_MSB:JM_OP_LSB] == JM_OP_SHIFT) && in_patterns &&
      shift_safe;
  bit tlr_move_allowed = 1'b0;
  bit tracker_left = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_sys || run_start) begin
      tlr_move_allowed <= 1'b0;
      tracker_left     <= 1'b0;
    end else begin
      if (cmd_taken) tlr_move_allowed <= word_is_move_tlr || word_is_trst || word_is_final_shift;
      if (busy && eng_tap_state != JM_TAP_RESET) tracker_left <= 1'b1;
    end
  end

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      cmd_taken && word_is_move_tlr |-> tlr_move_allowed)
  else $error("seq: MOVE Test-Logic-Reset where an update of captured bits could pass");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      watch_guard |-> tracker_left)
  else $error("seq: guard watched before the tracker left Test-Logic-Reset in the run");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      in_patterns |-> watch_guard)
  else $error("seq: guard not watched during PATTERNS");

endmodule

bind vox_lbist_seq vox_lbist_seq_chk u_seq_chk (.*);
