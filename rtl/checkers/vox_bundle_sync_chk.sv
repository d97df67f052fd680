// Bound checker for vox_bundle_sync: the code steps one bit at a time, SYNC
// kept until the source reset's round trip returns, the held word changed
// only by a send, m_valid held until taken, armed only after a run of
// request low, the echo WORD while held, every take a live sent word, one
// right outcome per send, and the valid/ready rules on both sides.

module vox_bundle_sync_chk #(
    parameter int WIDTH  = 32,
    parameter int STAGES = 2
) (
    input logic              src_clk,
    input logic              src_rst,
    input logic              s_valid,
    input logic              s_ready,
    input logic [ WIDTH-1:0] s_data,
    input logic              s_delivered,
    input logic              s_dropped,
    input logic              dst_clk,
    input logic              dst_rst,
    input logic              m_valid,
    input logic              m_ready,
    input logic [ WIDTH-1:0] m_data,
    input logic [       1:0] code_reg,
    input logic [ WIDTH-1:0] data_reg,
    input logic              send,
    input logic              ack_seen,
    input logic              dst_ack_reg,
    input logic              held_reg,
    input logic              armed_reg,
    input logic              take,
    input logic              src_rst_returned,
    input logic              dst_rst_reg,
    input logic [       1:0] echo_reg,
    input logic              request_low,
    input logic [STAGES-2:0] low_run_reg
);

  localparam logic [1:0] CODE_IDLE = 2'b00;
  localparam logic [1:0] CODE_SYNC = 2'b01;
  localparam logic [1:0] CODE_WORD = 2'b10;
  localparam logic [1:0] CODE_CANCEL = 2'b11;

  // Checker bookkeeping starts from 0: each side counts as reset from the
  // first edge that samples its reset. Sends are numbered on the source
  // clock; the destination records the number of the word it takes, the
  // source the number of a word it reports dropped.
  logic src_reset_seen = 1'b0;
  logic dst_reset_seen = 1'b0;
  logic src_rst_prev = 1'b0;
  logic src_released = 1'b0;
  logic outcome_pending = 1'b0;
  int unsigned send_seq = 0;
  int unsigned taken_seq = 0;
  int unsigned dropped_seq = 0;
  logic [WIDTH-1:0] sent_word = '0;

  wire both_reset = src_reset_seen && dst_reset_seen;

  always @(posedge src_clk) begin
    src_rst_prev <= src_rst;
    if (src_rst) src_reset_seen <= 1'b1;
    if (src_reset_seen && !src_rst) src_released <= 1'b1;
    if (src_rst) outcome_pending <= 1'b0;
    else if (send) outcome_pending <= 1'b1;
    else if (s_delivered || s_dropped) outcome_pending <= 1'b0;
    if (send && src_reset_seen) begin
      send_seq  <= send_seq + 1;
      sent_word <= s_data;
    end
    if (!src_rst && s_dropped) dropped_seq <= send_seq;
  end

  always @(posedge dst_clk) begin
    if (dst_rst) dst_reset_seen <= 1'b1;
    if (take && !dst_rst) taken_seq <= send_seq;
  end

  // ------------------------------------------------------------ source
  a_src_reset_state :
  assert property (@(posedge src_clk) src_rst |=> code_reg == CODE_SYNC)
  else $error("bundle_sync: source code %b after src_rst", code_reg);

  // One bit at a time: the destination never sees a mix of two codes.
  a_code_one_bit :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_reset_seen)
      !src_rst_prev |-> $countones(
      code_reg ^ $past(code_reg)
  ) <= 1)
  else $error("bundle_sync: source code %b -> %b", $past(code_reg), code_reg);

  // The round trip of the source reset is high from the edge after any
  // edge that samples src_rst, never a stale low, and SYNC waits for it.
  // Checked from the first reset after the source once left reset: the
  // simulation model of a catch sets on a rising input, and a registered
  // reset that powers up high has none until it has fallen once (the
  // hardware's set, like the formal model's, follows the level).
  a_reset_return_high :
  assert property (@(posedge src_clk) disable iff (!src_released) src_rst |=> src_rst_returned)
  else $error("bundle_sync: source reset round trip low after src_rst");

  a_sync_waits_reset_return :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_reset_seen)
      code_reg == CODE_SYNC && src_rst_returned |=> code_reg == CODE_SYNC)
  else $error("bundle_sync: SYNC left before the source reset's round trip returned");

  a_ready_only_idle :
  assert property (@(posedge src_clk) disable iff (!src_reset_seen)
      s_ready |-> code_reg == CODE_IDLE && !ack_seen)
  else $error("bundle_sync: s_ready high in source code %b", code_reg);

  // One-expression form: the held word changes only at a send.
  a_data_only_on_send :
  assert property (@(posedge src_clk) disable iff (!src_reset_seen) !send |=> $stable(data_reg))
  else $error("bundle_sync: held word %h -> %h without a send", $past(data_reg), data_reg);

  a_no_send_in_src_reset :
  assert property (@(posedge src_clk) src_rst |-> !send)
  else $error("bundle_sync: word sent at an edge that sampled the source reset");

  a_one_outcome :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_reset_seen)
      (s_delivered || s_dropped) |-> !(s_delivered && s_dropped) &&
      (code_reg == CODE_WORD || code_reg == CODE_CANCEL) && outcome_pending)
  else $error("bundle_sync: outcome without a word in flight, or both outcomes");

  a_send_when_resolved :
  assert property (@(posedge src_clk) disable iff (src_rst || !src_reset_seen)
      send |-> !outcome_pending)
  else $error("bundle_sync: word sent while the previous one is unresolved");

  a_delivered_was_taken :
  assert property (@(posedge src_clk) disable iff (src_rst || !both_reset)
      s_delivered |-> taken_seq == send_seq)
  else $error("bundle_sync: s_delivered for word %0d, last taken %0d", send_seq, taken_seq);

  a_dropped_not_taken :
  assert property (@(posedge src_clk) disable iff (src_rst || !both_reset)
      s_dropped |-> taken_seq != send_seq)
  else $error("bundle_sync: s_dropped for word %0d, which was taken", send_seq);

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

  a_dst_reset_state :
  assert property (@(posedge dst_clk) dst_rst |=> !dst_ack_reg && !held_reg && !armed_reg)
  else $error("bundle_sync: destination not in its reset state after dst_rst");

  a_m_valid_armed :
  assert property (@(posedge dst_clk) disable iff (!dst_reset_seen)
      m_valid |-> armed_reg && !dst_ack_reg)
  else $error("bundle_sync: m_valid before the request was seen low, or with the acknowledge");

  // Armed only after the request was seen low at STAGES edges in a row, and
  // seen as reset by the source until then.
  a_armed_after_low_run :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_reset_seen)
      !armed_reg ##1 armed_reg |-> $past(
      request_low && (&low_run_reg)
  ))
  else $error("bundle_sync: armed without the request seen low at %0d edges in a row", STAGES);

  a_unarmed_seen_as_reset :
  assert property (@(posedge dst_clk) disable iff (!dst_reset_seen) !armed_reg |-> dst_rst_reg)
  else $error("bundle_sync: destination unarmed but not shown as reset to the source");

  // A held word keeps the echo at WORD, so neither a cancel nor a source
  // reset can finish before it is taken.
  a_echo_word_while_held :
  assert property (@(posedge dst_clk) disable iff (!dst_reset_seen)
      held_reg |-> echo_reg == CODE_WORD)
  else $error("bundle_sync: word held with the echo at %b", echo_reg);

  a_m_valid_held :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_reset_seen)
      m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ))
  else $error("bundle_sync: m_valid dropped or m_data changed before m_ready");

  a_ack_rises_on_take :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !dst_reset_seen)
      !dst_ack_reg ##1 dst_ack_reg |-> $past(
      take
  ))
  else $error("bundle_sync: acknowledge rose without a take");

  // Every take is the latest word sent, not taken before and not reported
  // dropped: nothing delivered that was not sent, nothing twice, nothing
  // changed.
  a_take_is_sent_word :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !both_reset)
      take |-> send_seq != taken_seq && send_seq != dropped_seq && m_data == sent_word)
  else
    $error(
        "bundle_sync: took %h as word %0d (last taken %0d, dropped %0d, sent %h)",
        m_data,
        send_seq,
        taken_seq,
        dropped_seq,
        sent_word
    );

  // While offered, the word is the source's: the source is in WORD or
  // CANCEL, or reset and waiting for an echo that a held word keeps back.
  a_offered_word_held_by_source :
  assert property (@(posedge dst_clk) disable iff (dst_rst || !both_reset)
      m_valid |-> code_reg != CODE_IDLE)
  else $error("bundle_sync: word offered while the source is idle");

endmodule

bind vox_bundle_sync vox_bundle_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_bundle_sync_chk (.*);
