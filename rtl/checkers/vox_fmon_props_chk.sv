// The properties of vox_fmon's formal proofs (formal/fmon_*_props.sv) as
// concurrent assertions, bound into every simulation like the checkers: the
// bundle handshake's word fate, fault lowered only by an accepted CLEAR
// after a judged in-range window, judging only complete chained counts of
// the current window, LOSS in time, an illegal state code setting fault.

// One simulation-only file holds the bound modules of two units, so its
// module names cannot all match the file name.
/* verilator lint_off DECLFILENAME */

// Bundle handshake: only the last word sent can be offered (the data
// register changes only at a send), so a 2-bit mark per send names it; the
// destination copies it when it takes the word, the source when it reports
// the word dropped.
module vox_fmon_bundle_props_chk #(
    parameter int WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic [WIDTH-1:0] s_data,
    input logic             s_delivered,
    input logic             s_dropped,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             send
);

  logic             src_reset_seen = 1'b0;
  logic             dst_reset_seen = 1'b0;
  logic             sent_any = 1'b0;
  logic [      1:0] send_mark = 2'd0;
  logic [      1:0] taken_mark = 2'd0;
  logic [      1:0] dropped_mark = 2'd0;
  logic [WIDTH-1:0] sent_word = '0;
  // A new word's mark differs from the last word's and from the marks the
  // destination and the source copied for earlier words, so no earlier
  // take or drop can stand for it.
  function automatic logic [1:0] fresh_mark(input logic [1:0] a, input logic [1:0] b,
                                            input logic [1:0] c);
    for (int value = 0; value < 4; value++)
    if (2'(value) != a && 2'(value) != b && 2'(value) != c) return 2'(value);
    return a;
  endfunction

  wire take = m_valid && m_ready && !dst_rst;
  wire cur_taken = (taken_mark == send_mark);
  wire cur_dropped = sent_any && (dropped_mark == send_mark);
  wire both_reset = src_reset_seen && dst_reset_seen;

  always @(posedge src_clk) begin
    if (src_rst) src_reset_seen <= 1'b1;
    if (send) begin
      sent_any  <= 1'b1;
      send_mark <= fresh_mark(send_mark, taken_mark, dropped_mark);
      sent_word <= s_data;
    end
    if (!src_rst && s_dropped) dropped_mark <= send_mark;
  end

  always @(posedge dst_clk) begin
    if (dst_rst) dst_reset_seen <= 1'b1;
    if (take) taken_mark <= send_mark;
  end

  p_offered_word_sent_and_live :
  assert property (@(posedge dst_clk) disable iff (!both_reset)
      m_valid && !dst_rst |-> sent_any && !cur_taken && !cur_dropped && m_data == sent_word)
  else $error("bundle props: word offered that was not sent, was taken or was dropped");

  p_taken_once_and_not_dropped :
  assert property (@(posedge dst_clk) disable iff (!both_reset)
      take |-> sent_any && !cur_taken && !cur_dropped)
  else $error("bundle props: word taken twice, unsent or after it was dropped");

  p_offered_word_held_unchanged :
  assert property (@(posedge dst_clk) disable iff (!both_reset)
      m_valid && !m_ready && !dst_rst |=> dst_rst || (m_valid && $stable(
      m_data
  )))
  else $error("bundle props: offered word withdrawn or changed before m_ready");

  p_delivered_only_when_taken :
  assert property (@(posedge src_clk) disable iff (!both_reset)
      !src_rst && s_delivered |-> sent_any && cur_taken)
  else $error("bundle props: s_delivered for a word not taken");

  p_dropped_only_when_not_taken :
  assert property (@(posedge src_clk) disable iff (!both_reset)
      !src_rst && s_dropped |-> sent_any && !cur_taken)
  else $error("bundle props: s_dropped for a word taken");

endmodule

// Verdict unit: acceptance as the specification states it (a count word in
// WAIT with the current index); boundaries booked from the index step.
module vox_fmon_verdict_props_chk #(
    parameter int RESP_TIMEOUT = 16
) (
    input logic        clk_ref,
    input logic        rst_ref,
    input logic        s_count_valid,
    input logic [22:0] s_count_data,
    input logic        s_cmd_valid,
    input logic        s_cmd_ready,
    input logic [73:0] s_cmd_data,
    input logic [ 1:0] window_index,
    input logic        fault,
    input logic        in_range,
    input logic [ 2:0] state_reg,
    input logic [19:0] count_reg,
    input logic [19:0] judged_low_reg,
    input logic [19:0] judged_high_reg,
    input logic [15:0] window_count_reg,
    input logic        timed_out
);

  localparam logic [2:0] ST_WAIT = 3'd2;
  localparam logic [2:0] ST_JUDGE = 3'd3;
  localparam logic [2:0] ST_SELFTEST = 3'd4;
  localparam int LOSS_SLACK = 4;

  wire word_complete = s_count_data[22];
  wire [1:0] word_index = s_count_data[21:20];
  wire accept = !rst_ref && state_reg == ST_WAIT && s_count_valid && word_index == window_index;
  wire clear_taken = !rst_ref && s_cmd_valid && s_cmd_ready && s_cmd_data[57:56] == 2'd1;
  wire judged_in_band = state_reg == ST_JUDGE && count_reg >= judged_low_reg &&
      count_reg <= judged_high_reg;

  logic reset_seen = 1'b0;
  logic [1:0] index_prev = 2'b00;
  logic [1:0] boundaries = 2'd0;
  logic answered = 1'b0;
  logic chained = 1'b0;
  logic in_band_seen = 1'b0;
  logic [31:0] since_count = 0;
  logic loss_since = 1'b0;
  // The window lengths loaded at the last two boundaries (the window of the
  // last accepted count is one of them).
  logic [31:0] window_len = 0;
  logic [31:0] window_len_prev = 0;

  wire boundary_seen = window_index != index_prev;
  wire [1:0] boundaries_now = (boundary_seen && boundaries != 2'd2) ? boundaries + 2'd1 : boundaries;
  wire chained_now = boundary_seen ? answered : chained;
  wire judge_ok_now = word_complete && boundaries_now == 2'd2 && chained_now;
  wire clear_ok_now = clear_taken && in_range && in_band_seen;
  wire [31:0] loss_bound = ((window_len > window_len_prev) ? window_len : window_len_prev) +
      RESP_TIMEOUT + LOSS_SLACK;

  always @(posedge clk_ref) begin
    index_prev <= window_index;
    if (rst_ref) begin
      reset_seen      <= 1'b1;
      boundaries      <= 2'd0;
      answered        <= 1'b0;
      chained         <= 1'b0;
      in_band_seen    <= 1'b0;
      since_count     <= 0;
      loss_since      <= 1'b0;
      window_len      <= 32'(window_count_reg) + 1;
      window_len_prev <= 32'(window_count_reg) + 1;
    end else begin
      boundaries <= boundaries_now;
      chained <= chained_now;
      if (boundary_seen) begin
        answered        <= accept;
        // Loaded at the boundary edge with the new window length less one.
        window_len      <= 32'(window_count_reg) + 1;
        window_len_prev <= window_len;
      end else if (accept) answered <= 1'b1;
      if (judged_in_band) in_band_seen <= 1'b1;
      if (accept) begin
        since_count <= 0;
        loss_since  <= 1'b0;
      end else begin
        since_count <= since_count + 1;
        if (timed_out) loss_since <= 1'b1;
      end
    end
  end

  p_fault_falls_only_by_clear :
  assert property (@(posedge clk_ref) disable iff (!reset_seen) fault ##1 !fault |-> $past(
      clear_ok_now
  ))
  else $error("verdict props: fault fell without an accepted CLEAR after an in-range window");

  p_judged_only_complete_chained :
  assert property (@(posedge clk_ref) disable iff (!reset_seen)
      !rst_ref && state_reg == ST_WAIT ##1 state_reg == ST_JUDGE |-> $past(
      accept
  ) && $past(
      judge_ok_now
  ))
  else $error("verdict props: a count judged that was incomplete, partial or not chained");

  p_loss_in_time :
  assert property (@(posedge clk_ref) disable iff (!reset_seen || rst_ref)
      loss_since || since_count <= loss_bound)
  else $error("verdict props: no LOSS %0d cycles after the last count", since_count);

  p_upset_sets_fault :
  assert property (@(posedge clk_ref) !rst_ref && state_reg > ST_SELFTEST |=> fault && !in_range)
  else $error("verdict props: an illegal state code left fault low or in-range set");

endmodule

bind vox_bundle_sync vox_fmon_bundle_props_chk #(.WIDTH(WIDTH)) u_fmon_bundle_props_chk (.*);
bind vox_fmon_verdict vox_fmon_verdict_props_chk #(.RESP_TIMEOUT(RESP_TIMEOUT)) u_props_chk (.*);
