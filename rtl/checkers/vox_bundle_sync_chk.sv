// Bound checker for vox_bundle_sync: the held word and the request do not
// move while a word is pending, one acknowledge per request, m_valid low in
// destination reset, the power-up reset order, and the valid/ready rules on
// both sides.

module vox_bundle_sync_chk #(
    parameter int WIDTH  = 32,
    parameter int STAGES = 2
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             req_reg,
    input logic [WIDTH-1:0] data_reg,
    input logic             pending,
    input logic             ack_reg
);

  // The request/acknowledge pair starts from random values until the
  // destination has been reset once; checker bookkeeping starts from 0.
  logic dst_reset_seen = 1'b0;
  logic src_rst_prev = 1'b0;

  always @(posedge dst_clk) if (dst_rst) dst_reset_seen <= 1'b1;
  always @(posedge src_clk) src_rst_prev <= src_rst;

  // Power-up reset order: the loop's synchronizers are not reset, so a
  // power-up state may hold several transitions. With the request still,
  // STAGES + 1 destination edges in reset bring the request synchronizer and
  // the acknowledge to the request; STAGES more source edges in reset bring
  // the acknowledge synchronizer to it. Only then may the source reset end.
  localparam int DRAIN_DST_EDGES = STAGES + 1;
  localparam int DRAIN_SRC_EDGES = STAGES;
  int unsigned powerup_dst_edges = 0;
  int unsigned powerup_src_edges = 0;
  logic powerup_src_released = 1'b0;

  always @(posedge dst_clk)
    if (powerup_dst_edges < DRAIN_DST_EDGES)
      powerup_dst_edges <= dst_rst ? powerup_dst_edges + 1 : 0;

  always @(posedge src_clk) begin
    if (!src_rst) powerup_src_released <= 1'b1;
    else if (powerup_dst_edges >= DRAIN_DST_EDGES && powerup_src_edges < DRAIN_SRC_EDGES)
      powerup_src_edges <= powerup_src_edges + 1;
  end

  a_powerup_reset_order :
  assert property (@(posedge src_clk)
      !powerup_src_released && !src_rst |-> powerup_src_edges >= DRAIN_SRC_EDGES)
  else
    $error(
        "bundle_sync: source reset ended at power-up after %0d destination and %0d source edges in reset, at least %0d and then %0d required",
        powerup_dst_edges,
        powerup_src_edges,
        DRAIN_DST_EDGES,
        DRAIN_SRC_EDGES
    );

  // ------------------------------------------------------------ source
  // One-expression form for the formal flow: the held word and the request
  // change only on a handshake, and none is possible while pending.
  a_no_send_while_pending :
  assert property (@(posedge src_clk) pending |-> !s_ready)
  else $error("bundle_sync: s_ready high while a word is pending");

  a_data_stable_while_pending :
  assert property (@(posedge src_clk) pending |=> $stable(data_reg) && $stable(req_reg))
  else $error("bundle_sync: held word %h -> %h while pending", $past(data_reg), data_reg);

  a_req_moves_on_handshake :
  assert property (@(posedge src_clk) disable iff (!dst_reset_seen)
      !(s_valid && s_ready) |=> $stable(
      req_reg
  ) && $stable(
      data_reg
  ))
  else $error("bundle_sync: request or held word changed without a handshake");

  // No word starts at an edge that samples the source reset.
  a_no_send_in_src_reset :
  assert property (@(posedge src_clk) disable iff (!dst_reset_seen) src_rst |=> $stable(req_reg))
  else $error("bundle_sync: word sent at an edge that sampled the source reset");

  a_ready_low_in_src_reset :
  assert property (@(posedge src_clk) src_rst && src_rst_prev |-> !s_ready)
  else $error("bundle_sync: s_ready high under the source reset");

  // Environment rule: the source holds its word until it is taken.
  a_s_valid_held :
  assert property (@(posedge src_clk) disable iff (src_rst)
      s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ))
  else $error("bundle_sync: s_valid dropped or s_data changed before s_ready (source rule)");

  // ------------------------------------------------------------ destination
  a_m_valid_low_in_dst_reset :
  assert property (@(posedge dst_clk) dst_rst |-> !m_valid)
  else $error("bundle_sync: m_valid high under the destination reset");

  a_m_valid_held :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_reset_seen)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("bundle_sync: m_valid dropped or m_data changed before m_ready");

  // A taken word cannot be offered again: the next request needs the
  // acknowledge to reach the source first.
  a_one_ack_per_request :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_reset_seen)
      m_valid && m_ready |=> !m_valid)
  else $error("bundle_sync: word offered twice");

  // While offered, the word is the source's held word and the source still
  // counts it as pending.
  a_offered_word_pending :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_reset_seen)
      m_valid |-> pending && m_data == data_reg)
  else $error("bundle_sync: word offered while the source is not pending");

endmodule

bind vox_bundle_sync vox_bundle_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_bundle_sync_chk (.*);
