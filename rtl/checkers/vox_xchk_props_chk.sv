// The properties of vox_xchk's formal proofs (formal/xchk_*_props.sv) as
// concurrent assertions, bound into every simulation like the checkers:
// output precedence, counter step and fault latch, the self-test judging
// its own pin, the safe set while latched, the commit rule.

// One simulation-only file holds the bound modules of several units, so
// its module names cannot all match the file name.
/* verilator lint_off DECLFILENAME */

// Comparator: the forced safe set, B only after an agreeing valid compare,
// safe after a disagreeing or invalid one, the injected pin's hold.
module vox_xchk_compare_props_chk #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic [N_PINS-1:0] a_dly_o,
    input logic [N_PINS-1:0] a_dly_oe,
    input logic              a_valid,
    input logic [N_PINS-1:0] b_o,
    input logic [N_PINS-1:0] b_oe,
    input logic [N_PINS-1:0] inject_mask,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic              force_safe,
    input logic [N_PINS-1:0] out_o,
    input logic [N_PINS-1:0] out_oe
);

  wire [N_PINS-1:0] real_disagree = (a_dly_o ^ b_o) | (a_dly_oe ^ b_oe);
  wire [N_PINS-1:0] follow = {N_PINS{a_valid && !force_safe}} & ~real_disagree & ~inject_mask;
  wire [N_PINS-1:0] hold = {N_PINS{!force_safe}} & inject_mask;
  wire [N_PINS-1:0] to_safe = ~follow & ~hold;

  p_forced_safe :
  assert property (@(posedge clk_sys) !rst_sys && force_safe |=> out_o == $past(
      safe_o
  ) && out_oe == $past(
      safe_oe
  ))
  else $error("compare props: an output not safe after a forced-safe edge");

  p_follow_b :
  assert property (@(posedge clk_sys) !rst_sys |=> (out_o & $past(
      follow
  )) == ($past(
      b_o
  ) & $past(
      follow
  )) && (out_oe & $past(
      follow
  )) == ($past(
      b_oe
  ) & $past(
      follow
  )))
  else $error("compare props: a pin did not follow B after an agreeing valid compare");

  p_otherwise_safe :
  assert property (@(posedge clk_sys) !rst_sys |=> (out_o & $past(
      to_safe
  )) == ($past(
      safe_o
  ) & $past(
      to_safe
  )) && (out_oe & $past(
      to_safe
  )) == ($past(
      safe_oe
  ) & $past(
      to_safe
  )))
  else $error("compare props: a pin not safe after a disagreeing or invalid compare");

  p_inject_holds :
  assert property (@(posedge clk_sys) !rst_sys |=> (out_o & $past(
      hold
  )) == ($past(
      out_o
  ) & $past(
      hold
  )) && (out_oe & $past(
      hold
  )) == ($past(
      out_oe
  ) & $past(
      hold
  )))
  else $error("compare props: the injected pin did not hold");

endmodule

// Counter and latch: the step with floor and saturation, the fault rising
// exactly when the new count reaches the limit or a check fails, sticky.
module vox_xchk_bucket_props_chk #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              mismatch_any,
    input logic [N_PINS-1:0] diff_o,
    input logic [N_PINS-1:0] diff_oe,
    input logic [N_PINS-1:0] check_mask,
    input logic              selftest_fail,
    input logic [       7:0] weight,
    input logic [      15:0] limit,
    input logic              force_safe,
    input logic              fault,
    input logic [      15:0] disc_count
);

  localparam int COUNT_MAX = 65535;

  wire counted = mismatch_any || (((diff_o | diff_oe) & ~check_mask) != '0);
  wire [16:0] sum = 17'(disc_count) + 17'(weight);
  wire [15:0] exp_next = counted ? ((sum > 17'(COUNT_MAX)) ? 16'(COUNT_MAX) : sum[15:0]) :
      ((disc_count == 16'd0) ? 16'd0 : disc_count - 16'd1);
  wire reaches = exp_next >= limit;
  wire latch = !fault && (reaches || selftest_fail);

  // Bookkeeping starts at the first rst_sys (power-up values are free).
  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  p_count_step :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys |=> disc_count == $past(
      exp_next
  ))
  else $error("bucket props: count %0d, expected %0d", disc_count, $past(exp_next));

  p_fault_rises_exactly :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys && !fault |=> fault == $past(
      latch
  ))
  else $error("bucket props: the fault did not rise exactly at the reaching edge");

  p_fault_sticky :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys && fault |=> fault)
  else $error("bucket props: the fault fell without rst_sys");

  p_force_safe :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      force_safe == (fault || reaches || selftest_fail))
  else $error("bucket props: force_safe is not the fault latched or latching");

endmodule

// Self-test: the check judges the injected pin's own flags only; at least
// SELFTEST_MIN_PERIOD edges between injections.
module vox_xchk_selftest_props_chk #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic [N_PINS-1:0] diff_o,
    input logic [N_PINS-1:0] diff_oe,
    input logic [N_PINS-1:0] inject_mask,
    input logic [N_PINS-1:0] check_mask,
    input logic              selftest_fail
);

  localparam int MIN_PERIOD = 7;

  wire seen_o = (diff_o & check_mask) != '0;
  wire seen_oe = (diff_oe & check_mask) != '0;
  logic [3:0] since_inject = 4'd15;
  logic rst_seen = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_sys) rst_seen <= 1'b1;
    if (rst_sys) since_inject <= 4'd15;
    else if (inject_mask != '0) since_inject <= 4'd1;
    else if (since_inject != 4'd15) since_inject <= since_inject + 4'd1;
  end

  p_judges_injected_pin :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      selftest_fail == (check_mask != '0 && !(seen_o && seen_oe)))
  else $error("selftest props: the check did not judge the injected pin's flags only");

  p_min_period :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      inject_mask != '0 |-> since_inject >= 4'(MIN_PERIOD))
  else $error("selftest props: injections %0d edges apart", since_inject);

endmodule

// Configuration: the active set changes only at the edge that makes a
// COMMIT record; a refused COMMIT changes no active value, and with code 4
// or 6 not the shadow either.
module vox_xchk_cfg_ctrl_props_chk #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic [       7:0] weight,
    input logic [      15:0] limit,
    input logic [      15:0] sweep_period,
    input logic [N_PINS-1:0] shadow_o_reg,
    input logic [N_PINS-1:0] shadow_oe_reg,
    input logic [       7:0] shadow_weight_reg,
    input logic [      15:0] shadow_limit_reg,
    input logic [      15:0] shadow_period_reg,
    input logic              m_rec_valid,
    input logic              m_rec_ready,
    input logic [      31:0] m_rec_data
);

  localparam logic [3:0] TYPE_COMMIT = 4'd5;
  localparam logic [3:0] TYPE_CFG_ERROR = 4'd6;
  localparam logic [6:0] TAG_COMMIT = 7'h40;

  wire [2*N_PINS+8+16+16-1:0] active = {safe_o, safe_oe, weight, limit, sweep_period};
  wire [2*N_PINS+8+16+16-1:0] shadow = {
    shadow_o_reg, shadow_oe_reg, shadow_weight_reg, shadow_limit_reg, shadow_period_reg
  };
  // A record entered the record register at this edge: it is valid now and
  // the register was empty or handed over before the edge.
  logic rec_free_before = 1'b1;
  logic rst_seen = 1'b0;
  always @(posedge clk_sys) begin
    if (rst_sys) rst_seen <= 1'b1;
    rec_free_before <= rst_sys || !m_rec_valid || m_rec_ready;
  end
  wire rec_new = m_rec_valid && rec_free_before;
  wire new_commit = rec_new && m_rec_data[31:28] == TYPE_COMMIT;
  wire new_refusal = rec_new && m_rec_data[31:28] == TYPE_CFG_ERROR &&
      m_rec_data[26:20] == TAG_COMMIT;
  wire refusal_keeps_shadow = m_rec_data[19:0] == 20'd4 || m_rec_data[19:0] == 20'd6;

  p_active_only_on_commit :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys ##1 !rst_sys && active !=
      $past(
      active
  ) |-> new_commit)
  else $error("cfg props: the active set changed without a COMMIT record");

  p_refused_commit_keeps_active :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys ##1 !rst_sys && new_refusal
      |-> active == $past(
      active
  ))
  else $error("cfg props: a refused COMMIT changed the active set");

  p_refused_commit_keeps_shadow :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys ##1 !rst_sys && new_refusal
      && refusal_keeps_shadow |-> shadow == $past(
      shadow
  ))
  else $error("cfg props: a COMMIT refused with code 4 or 6 changed the shadow");

  p_shadow_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      shadow_weight_reg != 8'd0 && shadow_limit_reg != 16'd0 &&
      (shadow_period_reg == 16'd0 || shadow_period_reg >= 16'd7))
  else $error("cfg props: shadow breaks W >= 1, L >= 1, P = 0 or >= 7");

  p_active_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      weight != 8'd0 && limit >= 16'(weight) &&
      (sweep_period == 16'd0 || sweep_period >= 16'd7))
  else $error("cfg props: active set breaks W >= 1, L >= W, P = 0 or >= 7");

endmodule

// Top level: from the edge that latches the fault until rst_sys every pin
// shows the safe set.
module vox_xchk_props_chk #(
    parameter integer N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              fault,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic [N_PINS-1:0] out_o,
    input logic [N_PINS-1:0] out_oe
);

  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  p_safe_while_fault :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys ##1 fault |-> out_o == $past(
      safe_o
  ) && out_oe == $past(
      safe_oe
  ))
  else $error("top props: an output not safe while the fault is latched");

endmodule

bind vox_xchk_compare vox_xchk_compare_props_chk #(.N_PINS(N_PINS)) u_compare_props_chk (.*);
bind vox_xchk_bucket vox_xchk_bucket_props_chk #(.N_PINS(N_PINS)) u_bucket_props_chk (.*);
bind vox_xchk_selftest vox_xchk_selftest_props_chk #(.N_PINS(N_PINS)) u_selftest_props_chk (.*);
bind vox_xchk_cfg_ctrl vox_xchk_cfg_ctrl_props_chk #(.N_PINS(N_PINS)) u_cfg_ctrl_props_chk (.*);
bind vox_xchk vox_xchk_props_chk #(.N_PINS(N_PINS)) u_props_chk (.*);
