// Proof harness for vox_xchk's checking core: the skew line, the comparator
// and output stage, the counter and fault latch and the self-test, wired as
// the top level wires them, with the active set (safe set, W, L, P) and the
// self-test commands free under the commit rule. Proves at the block's
// outputs: from the edge that latches the fault until rst_sys every pin
// shows the safe set; the fault never falls without rst_sys; a pin follows
// B only after an agreeing valid compare (A taken SKEW edges earlier, no
// rst_sys in between), else it is safe or (injected) holds. Expected values
// are written from the specification.

module xchk_core_formal #(
    parameter integer N_PINS = 2,
    parameter integer SKEW   = 2
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic [N_PINS-1:0] a_o,
    input logic [N_PINS-1:0] a_oe,
    input logic [N_PINS-1:0] b_o,
    input logic [N_PINS-1:0] b_oe,
    input logic [N_PINS-1:0] safe_o,
    input logic [N_PINS-1:0] safe_oe,
    input logic [       7:0] weight,
    input logic [      15:0] limit,
    input logic [      15:0] sweep_period,
    input logic              selftest_start,
    input logic [       7:0] selftest_pin,
    input logic              m_rec_ready
);

  wire [N_PINS-1:0] a_dly_o, a_dly_oe, inject_mask, check_mask, out_o, out_oe;
  wire [N_PINS-1:0] diff_o, diff_oe, stage_b_o, stage_b_oe;
  wire a_valid, force_safe, mismatch_any, selftest_fail, selftest_busy, fault;
  wire [ 1:0] fault_cause;
  wire [15:0] disc_count;
  wire [19:0] sweep_count;
  wire bucket_rec_valid, selftest_rec_valid;
  wire [31:0] bucket_rec_data, selftest_rec_data;
  wire [15:0] fault_level = limit - 16'(weight);

  vox_xchk_skew_line #(
      .N_PINS(N_PINS),
      .SKEW  (SKEW)
  ) u_skew_line (
      .clk_sys (clk_sys),
      .rst_sys (rst_sys),
      .a_o     (a_o),
      .a_oe    (a_oe),
      .a_dly_o (a_dly_o),
      .a_dly_oe(a_dly_oe),
      .a_valid (a_valid)
  );

  vox_xchk_compare #(
      .N_PINS(N_PINS)
  ) u_compare (
      .clk_sys     (clk_sys),
      .rst_sys     (rst_sys),
      .a_dly_o     (a_dly_o),
      .a_dly_oe    (a_dly_oe),
      .a_valid     (a_valid),
      .b_o         (b_o),
      .b_oe        (b_oe),
      .inject_mask (inject_mask),
      .safe_o      (safe_o),
      .safe_oe     (safe_oe),
      .force_safe  (force_safe),
      .out_o       (out_o),
      .out_oe      (out_oe),
      .mismatch_any(mismatch_any),
      .diff_o      (diff_o),
      .diff_oe     (diff_oe),
      .stage_b_o   (stage_b_o),
      .stage_b_oe  (stage_b_oe)
  );

  vox_xchk_bucket #(
      .N_PINS(N_PINS)
  ) u_bucket (
      .clk_sys      (clk_sys),
      .rst_sys      (rst_sys),
      .mismatch_any (mismatch_any),
      .diff_o       (diff_o),
      .diff_oe      (diff_oe),
      .stage_b_o    (stage_b_o),
      .stage_b_oe   (stage_b_oe),
      .check_mask   (check_mask),
      .selftest_fail(selftest_fail),
      .weight       (weight),
      .limit        (limit),
      .fault_level  (fault_level),
      .force_safe   (force_safe),
      .fault        (fault),
      .fault_cause  (fault_cause),
      .disc_count   (disc_count),
      .m_rec_valid  (bucket_rec_valid),
      .m_rec_ready  (m_rec_ready),
      .m_rec_data   (bucket_rec_data)
  );

  vox_xchk_selftest #(
      .N_PINS(N_PINS)
  ) u_selftest (
      .clk_sys       (clk_sys),
      .rst_sys       (rst_sys),
      .selftest_start(selftest_start),
      .selftest_pin  (selftest_pin),
      .sweep_period  (sweep_period),
      .diff_o        (diff_o),
      .diff_oe       (diff_oe),
      .inject_mask   (inject_mask),
      .check_mask    (check_mask),
      .selftest_fail (selftest_fail),
      .selftest_busy (selftest_busy),
      .sweep_count   (sweep_count),
      .m_rec_valid   (selftest_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_data    (selftest_rec_data)
  );

  // ---------------------------------------------------------------- environment
  // The active set under the commit rule; cfg_ctrl starts a self-test only
  // on an existing pin and while not busy; the period is 0 or >= 7.
  always_comb begin
    m_weight_legal : assume (weight != 8'd0 && limit >= 16'(weight));
    m_pin_exists : assume (!selftest_start || 32'(selftest_pin) < N_PINS);
    m_start_not_busy : assume (!selftest_start || !selftest_busy);
    m_period_legal : assume (sweep_period == 16'd0 || sweep_period >= 16'd7);
  end

  // ---------------------------------------------------------------- reference
  // A by edge over the last SKEW edges, and the edges since the last one
  // that sampled rst_sys: the specification's compare at edge n uses A at
  // n - SKEW and is valid when none of the edges n - SKEW .. n - 1 sampled
  // rst_sys.
  logic [N_PINS*(SKEW+1)-1:0] hist_o, hist_oe;
  logic [3:0] since_rst = 4'd0;
  logic [3:0] edges_seen = 4'd0;
  logic past_valid = 1'b0;
  logic past_rst, past_fault, past_force;
  logic [N_PINS-1:0] past_safe_o, past_safe_oe, past_b_o, past_b_oe, past_follow, past_to_safe;
  logic [N_PINS-1:0] past_hold, past_out_o, past_out_oe;

  always_comb begin
    hist_o[N_PINS-1:0]  = a_o;
    hist_oe[N_PINS-1:0] = a_oe;
  end

  generate
    if (SKEW > 0) begin : g_hist
      always @(posedge clk_sys) begin
        hist_o[N_PINS*(SKEW+1)-1:N_PINS]  <= hist_o[N_PINS*SKEW-1:0];
        hist_oe[N_PINS*(SKEW+1)-1:N_PINS] <= hist_oe[N_PINS*SKEW-1:0];
      end
    end
  endgenerate

  wire [N_PINS-1:0] a_then_o = hist_o[N_PINS*SKEW+:N_PINS];
  wire [N_PINS-1:0] a_then_oe = hist_oe[N_PINS*SKEW+:N_PINS];
  wire ref_valid = since_rst >= 4'(SKEW);

  wire [N_PINS-1:0] ref_disagree = (a_then_o ^ b_o) | (a_then_oe ^ b_oe);
  wire [N_PINS-1:0] follow = {N_PINS{ref_valid && !force_safe}} & ~ref_disagree & ~inject_mask;
  wire [N_PINS-1:0] hold = {N_PINS{!force_safe}} & inject_mask;
  wire [N_PINS-1:0] to_safe = ~follow & ~hold;

  always @(posedge clk_sys) begin
    past_valid <= 1'b1;
    if (edges_seen != 4'd15) edges_seen <= edges_seen + 4'd1;
    if (rst_sys) since_rst <= 4'd0;
    else if (since_rst != 4'd15) since_rst <= since_rst + 4'd1;
    past_rst     <= rst_sys;
    past_fault   <= fault;
    past_force   <= force_safe;
    past_safe_o  <= safe_o;
    past_safe_oe <= safe_oe;
    past_b_o     <= b_o;
    past_b_oe    <= b_oe;
    past_follow  <= follow;
    past_to_safe <= to_safe;
    past_hold    <= hold;
    past_out_o   <= out_o;
    past_out_oe  <= out_oe;
  end

  wire checked = past_valid && !past_rst;
  // Only after the history covers SKEW edges (the skew line's data flops
  // are not reset and power up free).
  wire checked_deep = checked && edges_seen > 4'(SKEW + 1);

  always_comb begin
    m_reset_first : assume (past_valid || rst_sys);
    // From the latching edge on until rst_sys: every pin safe, the fault held.
    a_safe_while_fault :
    assert (!(checked && fault) || (out_o == past_safe_o && out_oe == past_safe_oe));
    a_fault_held : assert (!(checked && past_fault) || fault);
    // A pin follows B only after an agreeing valid compare; safe after a
    // disagreeing or invalid one; an injected pin holds.
    a_follow_b :
    assert (!checked_deep || ((out_o & past_follow) == (past_b_o & past_follow) &&
                              (out_oe & past_follow) == (past_b_oe & past_follow)));
    a_otherwise_safe :
    assert (!checked_deep || ((out_o & past_to_safe) == (past_safe_o & past_to_safe) &&
                              (out_oe & past_to_safe) == (past_safe_oe & past_to_safe)));
    a_inject_holds :
    assert (!checked_deep || ((out_o & past_hold) == (past_out_o & past_hold) &&
                              (out_oe & past_hold) == (past_out_oe & past_hold)));
  end

endmodule
