// Proof harness for vox_bundle_sync, both clocks and both resets free
// inputs of the multiclock model, every flop from any power-up value: no
// word offered or taken that was not sent, none taken twice or after it was
// reported dropped, an offered word unchanged until taken, and the source's
// delivered and dropped reports right. Environment: each side's reset holds
// from power-up until its clock's first edge samples it.

module fmon_bundle_sync_props #(
    parameter int WIDTH   = 2,
    parameter int RST_MIN = 1
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             s_delivered,
    input logic             s_dropped,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    // internal
    input logic             send
);

  // ------------------------------------------------------------ environment
  // Each reset holds from power-up until RST_MIN edges of its clock have
  // sampled it, and every later assertion lasts RST_MIN edges too: 1 is the
  // common unit's own rule, 4 vox_fmon's (Integration requirements).
  logic [2:0] src_rst_edges = 3'd0;
  logic [2:0] dst_rst_edges = 3'd0;
  logic src_reset_done = 1'b0;
  logic dst_reset_done = 1'b0;

  always @(posedge src_clk) begin
    if (src_rst && src_rst_edges != 3'(RST_MIN)) src_rst_edges <= src_rst_edges + 3'd1;
    else if (!src_rst) src_rst_edges <= 3'd0;
    if (src_rst && src_rst_edges == 3'(RST_MIN - 1)) src_reset_done <= 1'b1;
  end
  always @(posedge dst_clk) begin
    if (dst_rst && dst_rst_edges != 3'(RST_MIN)) dst_rst_edges <= dst_rst_edges + 3'd1;
    else if (!dst_rst) dst_rst_edges <= 3'd0;
    if (dst_rst && dst_rst_edges == 3'(RST_MIN - 1)) dst_reset_done <= 1'b1;
  end

  always_comb begin
    m_src_reset_from_power_up : assume (src_reset_done || src_rst);
    m_dst_reset_from_power_up : assume (dst_reset_done || dst_rst);
    m_src_reset_held : assume (src_rst_edges == 3'd0 || src_rst_edges == 3'(RST_MIN) || src_rst);
    m_dst_reset_held : assume (dst_rst_edges == 3'd0 || dst_rst_edges == 3'(RST_MIN) || dst_rst);
  end

  // ------------------------------------------------------------ bookkeeping
  // Only the last word sent can be offered (the data register changes only
  // at a send), so a 2-bit mark per send names it; the destination copies it
  // when it takes the word, the source when it reports the word dropped.
  logic             sent_any = 1'b0;
  logic [      1:0] send_mark = 2'd0;
  logic [      1:0] taken_mark = 2'd0;
  logic [      1:0] dropped_mark = 2'd0;
  logic [WIDTH-1:0] sent_word;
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

  always @(posedge src_clk) begin
    if (send) begin
      sent_any  <= 1'b1;
      send_mark <= fresh_mark(send_mark, taken_mark, dropped_mark);
      sent_word <= s_data;
    end
    if (!src_rst && s_dropped) dropped_mark <= send_mark;
  end

  always @(posedge dst_clk) if (take) taken_mark <= send_mark;

  // Violations, registered at the edge of the clock that sees them.
  logic bad_offer = 1'b0;
  logic bad_take = 1'b0;
  logic bad_change = 1'b0;
  logic bad_delivered = 1'b0;
  logic bad_dropped = 1'b0;
  logic was_held = 1'b0;
  logic [WIDTH-1:0] held_data;

  always @(posedge dst_clk) begin
    was_held  <= m_valid && !m_ready && !dst_rst;
    held_data <= m_data;
    if (dst_reset_done && src_reset_done) begin
      // Offered: a word sent, not yet taken nor dropped, as it was sent.
      if (m_valid && !dst_rst && (!sent_any || cur_taken || cur_dropped || m_data != sent_word))
        bad_offer <= 1'b1;
      if (take && (!sent_any || cur_taken || cur_dropped)) bad_take <= 1'b1;
      // Held until taken, unchanged.
      if (was_held && !dst_rst && (!m_valid || m_data != held_data)) bad_change <= 1'b1;
    end
  end

  always @(posedge src_clk) begin
    if (dst_reset_done && src_reset_done && !src_rst) begin
      if (s_delivered && (!sent_any || !cur_taken)) bad_delivered <= 1'b1;
      if (s_dropped && (!sent_any || cur_taken)) bad_dropped <= 1'b1;
    end
  end

  always_comb begin
    a_offered_word_sent_and_live : assert (!bad_offer);
    a_taken_once_and_not_dropped : assert (!bad_take);
    a_offered_word_held_unchanged : assert (!bad_change);
    a_delivered_only_when_taken : assert (!bad_delivered);
    a_dropped_only_when_not_taken : assert (!bad_dropped);
  end

  // Reachability: a word delivered, one dropped, one taken after a source
  // reset.
  logic src_rst_in_flight = 1'b0;
  always @(posedge src_clk) begin
    if (send) src_rst_in_flight <= 1'b0;
    else if (src_rst && sent_any) src_rst_in_flight <= 1'b1;
  end
  always_comb begin
    c_delivered : cover (src_reset_done && dst_reset_done && !src_rst && s_delivered);
    c_dropped : cover (src_reset_done && dst_reset_done && !src_rst && s_dropped);
    c_taken_after_src_reset : cover (src_rst_in_flight && take && !cur_taken);
  end

endmodule
