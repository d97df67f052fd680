// Bound checker for the vox_xchk top level: end-to-end safe bias (a
// disagreement between A, SKEW edges earlier, and B puts the pin safe one
// edge later), agreement to output, every pin safe while the fault is
// latched, the fault never released without rst_sys, stream rules, resets.

module vox_xchk_chk #(
    parameter int                N_PINS        = 16,
    parameter int                SKEW          = 0,
    parameter logic [N_PINS-1:0] RESET_SAFE_O  = '0,
    parameter logic [N_PINS-1:0] RESET_SAFE_OE = '0
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic [N_PINS-1:0] a_o,
    input logic [N_PINS-1:0] a_oe,
    input logic [N_PINS-1:0] b_o,
    input logic [N_PINS-1:0] b_oe,
    input logic [N_PINS-1:0] out_o,
    input logic [N_PINS-1:0] out_oe,
    input logic              fault,
    input logic              s_cfg_valid,
    input logic              s_cfg_ready,
    input logic [      31:0] s_cfg_data,
    input logic              m_evt_valid,
    input logic              m_evt_ready,
    input logic [      31:0] m_evt_data,
    // Internal nets of the top level.
    input logic              a_valid,
    input logic [N_PINS-1:0] inject_mask,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic              force_safe
);

  `include "vox_xchk_defs.vh"

  // Checker-only state: clk_sys edges since time 0, saturating, so that
  // properties looking SKEW + 1 edges back have that history.
  int unsigned edge_count = 0;

  always @(posedge clk_sys) if (edge_count <= SKEW + 1) edge_count <= edge_count + 1;

  wire history_ok = (edge_count > SKEW + 1);
  wire [3:0] evt_type = m_evt_data[EVT_TYPE_MSB:EVT_TYPE_LSB];

  // A as the comparator is meant to see it: SKEW edges earlier, from the ports.
  logic [N_PINS-1:0] a_seen_o;
  logic [N_PINS-1:0] a_seen_oe;

  generate
    if (SKEW == 0) begin : g_direct
      assign a_seen_o  = a_o;
      assign a_seen_oe = a_oe;
    end else begin : g_delayed
      // Checker-only history of A, never synthesized.
      logic [N_PINS-1:0] a_hist_o [SKEW];
      logic [N_PINS-1:0] a_hist_oe[SKEW];

      always @(posedge clk_sys) begin
        a_hist_o[0]  <= a_o;
        a_hist_oe[0] <= a_oe;
        for (int stage = 1; stage < SKEW; stage++) begin
          a_hist_o[stage]  <= a_hist_o[stage-1];
          a_hist_oe[stage] <= a_hist_oe[stage-1];
        end
      end

      assign a_seen_o  = a_hist_o[SKEW-1];
      assign a_seen_oe = a_hist_oe[SKEW-1];
    end
  endgenerate

  wire [N_PINS-1:0] port_diff = ((a_seen_o ^ b_o) | (a_seen_oe ^ b_oe)) & ~inject_mask;
  wire [N_PINS-1:0] port_agree = ~((a_seen_o ^ b_o) | (a_seen_oe ^ b_oe)) & ~inject_mask;

  a_disagree_safe_next_edge :
  assert property (@(posedge clk_sys) history_ok && !rst_sys |=> ((out_o ^ $past(
      safe_o
  )) & $past(
      port_diff
  )) == '0 && ((out_oe ^ $past(
      safe_oe
  )) & $past(
      port_diff
  )) == '0)
  else $error("vox_xchk: a pin on which A and B disagreed is not safe one edge later");

  a_agree_follows_b :
  assert property (@(posedge clk_sys) history_ok && !rst_sys && a_valid && !force_safe |=>
      ((out_o ^ $past(
      b_o
  )) & $past(
      port_agree
  )) == '0 && ((out_oe ^ $past(
      b_oe
  )) & $past(
      port_agree
  )) == '0)
  else $error("vox_xchk: an agreeing pin does not follow the channels one edge later");

  a_fault_all_safe :
  assert property (@(posedge clk_sys) history_ok && fault |-> out_o == $past(
      safe_o
  ) && out_oe == $past(
      safe_oe
  ))
  else $error("vox_xchk: fault latched but out %h/%h not the safe set", out_o, out_oe);

  a_fault_sticky :
  assert property (@(posedge clk_sys) fault && !rst_sys |=> fault)
  else $error("vox_xchk: fault released without rst_sys");

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys |=>
      out_o == RESET_SAFE_O && out_oe == RESET_SAFE_OE && !fault && !m_evt_valid && !s_cfg_ready)
  else $error("vox_xchk: outputs not at their reset values after rst_sys");

  // Config word stream: the source holds a word until it is taken.
  a_s_cfg_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_valid && !s_cfg_ready |=> s_cfg_valid && $stable(
      s_cfg_data
  ))
  else $error("vox_xchk: s_cfg word withdrawn or changed before it was taken");

  // Event record stream: the block holds a record until it is taken.
  a_m_evt_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ))
  else $error("vox_xchk: m_evt record withdrawn or changed before it was taken");

  a_evt_type_known :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid |-> (evt_type >= EVT_MISMATCH && evt_type <= EVT_READBACK) ||
      evt_type == EVT_SWEEP)
  else $error("vox_xchk: record of unknown type %0d", evt_type);

endmodule

bind vox_xchk vox_xchk_chk #(
    .N_PINS       (N_PINS),
    .SKEW         (SKEW),
    .RESET_SAFE_O (RESET_SAFE_O),
    .RESET_SAFE_OE(RESET_SAFE_OE)
) u_vox_xchk_chk (.*);
