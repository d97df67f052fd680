// Proof harness for vox_fmon_verdict: fault lowered only by an accepted
// CLEAR after a judged in-range window since rst_ref; no count judged unless
// complete, from the current window and chained; LOSS within window +
// timeout + 4 reference cycles of the last count accepted; an illegal state
// code sets fault. Ports free except the settings' WINDOW, which the
// harness holds at the parameter so that the timeout bound has one window
// length.

module fmon_verdict_props #(
    parameter int WINDOW = 16,
    parameter int RESP_TIMEOUT = 8,
    // 0: rst_ref from power-up (the first edge samples it); 1: any initial
    // state, no reset required (an upset at any time).
    parameter bit FREE_START = 1'b0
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
    // internal
    input logic [ 2:0] state_reg,
    input logic [19:0] count_reg,
    input logic [19:0] judged_low_reg,
    input logic [19:0] judged_high_reg,
    input logic        timed_out
);

  localparam logic [2:0] ST_WAIT = 3'd2;
  localparam logic [2:0] ST_JUDGE = 3'd3;
  localparam logic [2:0] ST_SELFTEST = 3'd4;
  localparam int LOSS_BOUND = WINDOW + RESP_TIMEOUT + 4;

  // ------------------------------------------------------------ environment
  logic reset_done = 1'b0;
  always @(posedge clk_ref) if (rst_ref) reset_done <= 1'b1;
  always_comb begin
    if (!FREE_START) m_reset_from_power_up : assume (reset_done || rst_ref);
    m_window_fixed : assume (s_cmd_data[55:40] == 16'(WINDOW));
  end

  // ------------------------------------------------------------ observation
  // Acceptance as the specification states it: a count word in WAIT whose
  // index is the current one.
  wire word_complete = s_count_data[22];
  wire [1:0] word_index = s_count_data[21:20];
  wire accept = !rst_ref && state_reg == ST_WAIT && s_count_valid && word_index == window_index;
  wire clear_taken = !rst_ref && s_cmd_valid && s_cmd_ready && s_cmd_data[57:56] == 2'd1;
  wire       judged_in_band = state_reg == ST_JUDGE && count_reg >= judged_low_reg &&
      count_reg <= judged_high_reg;

  logic [1:0] index_prev = 2'b00;
  logic [1:0] boundaries = 2'd0;  // since rst_ref, saturating at 2
  logic answered = 1'b0;  // a word accepted since the last boundary
  logic chained = 1'b0;  // one was accepted in the previous boundary's wait
  logic in_band_seen = 1'b0;  // a judged in-range window since rst_ref
  logic fault_prev = 1'b0;
  logic clear_ok_at_edge = 1'b0;
  logic entered_by_accept = 1'b0;
  logic was_wait = 1'b0;
  logic judge_ok = 1'b0;
  logic upset_at_edge = 1'b0;
  logic [6:0] since_count = 7'd0;
  logic loss_since = 1'b0;

  // The index steps at a boundary edge; the harness books the step at the
  // next edge, which may already take that wait's first word.
  wire boundary_seen = window_index != index_prev;
  wire [1:0] boundaries_now = (boundary_seen && boundaries != 2'd2) ? boundaries + 2'd1 : boundaries;
  wire chained_now = boundary_seen ? answered : chained;

  always @(posedge clk_ref) begin
    index_prev <= window_index;
    fault_prev <= fault;
    clear_ok_at_edge <= clear_taken && in_range && in_band_seen;
    upset_at_edge <= !rst_ref && state_reg > ST_SELFTEST;
    entered_by_accept <= accept;
    was_wait <= !rst_ref && state_reg == ST_WAIT;
    judge_ok <= word_complete && boundaries_now == 2'd2 && chained_now;
    if (rst_ref) begin
      boundaries   <= 2'd0;
      answered     <= 1'b0;
      chained      <= 1'b0;
      in_band_seen <= 1'b0;
      since_count  <= 7'd0;
      loss_since   <= 1'b0;
    end else begin
      boundaries <= boundaries_now;
      chained <= chained_now;
      if (boundary_seen) answered <= accept;
      else if (accept) answered <= 1'b1;
      if (judged_in_band) in_band_seen <= 1'b1;
      if (accept) begin
        since_count <= 7'd0;
        loss_since  <= 1'b0;
      end else begin
        if (since_count != 7'h7F) since_count <= since_count + 7'd1;
        if (timed_out) loss_since <= 1'b1;
      end
    end
  end

  always_comb begin
    // fault falls only at an edge that took a CLEAR while in range, after a
    // judged in-range window since rst_ref.
    if (!FREE_START)
      a_fault_falls_only_by_clear : assert (!(fault_prev && !fault) || clear_ok_at_edge);
    // A window judged (JUDGE entered) only with a complete word from the
    // current window, the window after rst_ref's partial one, chained.
    if (!FREE_START)
      a_judged_only_complete_chained :
      assert (!(state_reg == ST_JUDGE && was_wait) || (entered_by_accept && judge_ok));
    // LOSS within W + RT + 4 cycles of the last count accepted (or rst_ref).
    if (!FREE_START) a_loss_in_time : assert (loss_since || since_count <= 7'(LOSS_BOUND));
    // An illegal state code sets fault and clears the in-range flag.
    a_upset_sets_fault : assert (!upset_at_edge || (fault && !in_range));
  end

  always_comb begin
    if (!FREE_START) begin
      c_fault_cleared : cover (fault_prev && !fault);
      c_judged : cover (state_reg == ST_SELFTEST);
      c_loss : cover (loss_since);
    end
  end

endmodule
