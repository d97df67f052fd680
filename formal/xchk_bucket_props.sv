// Proof harness for vox_xchk_bucket: the counter's step (+W saturating at
// 65535 for a counted compare, -1 with floor 0 otherwise, where a compare
// counts when mismatch_any or a flag outside the check mask is set), the
// fault rising exactly at the edge whose new count reaches the limit or that
// decides a failed self-test, never falling without rst_sys, force_safe,
// the cause, one FAULT record per latch. Expected values are written from
// the specification's tables, not from the design.

module vox_xchk_bucket_props #(
    parameter integer N_PINS = 3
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
    input logic [      15:0] fault_level,
    input logic              force_safe,
    input logic              fault,
    input logic [       1:0] fault_cause,
    input logic [      15:0] disc_count,
    input logic              m_rec_valid,
    input logic              m_rec_ready,
    input logic [      31:0] m_rec_data
);

  localparam int COUNT_MAX = 65535;
  localparam logic [3:0] TYPE_FAULT = 4'd2;

  // The active set's rules (cfg_ctrl's commit rule): W >= 1, L >= W, and the
  // level is L - W.
  always_comb begin
    m_weight_legal : assume (weight != 8'd0 && limit >= 16'(weight));
    m_level : assume (fault_level == limit - 16'(weight));
  end

  wire counted = mismatch_any || (((diff_o | diff_oe) & ~check_mask) != '0);
  wire [16:0] sum = 17'(disc_count) + 17'(weight);
  wire [15:0] exp_next = counted ? ((sum > 17'(COUNT_MAX)) ? 16'(COUNT_MAX) : sum[15:0]) :
      ((disc_count == 16'd0) ? 16'd0 : disc_count - 16'd1);
  wire reaches = exp_next >= limit;
  wire latch = !fault && (reaches || selftest_fail);

  logic past_valid = 1'b0;
  logic past_rst;
  logic [15:0] past_exp_next;
  logic past_fault;
  logic past_latch;
  logic past_reaches;
  logic past_selftest_fail;
  logic past_fault_offered;
  logic [15:0] fault_records;

  wire fault_offered = m_rec_valid && m_rec_data[31:28] == TYPE_FAULT;
  wire fault_taken = fault_offered && m_rec_ready;

  always @(posedge clk_sys) begin
    past_valid         <= 1'b1;
    past_rst           <= rst_sys;
    past_exp_next      <= exp_next;
    past_fault         <= fault;
    past_latch         <= latch;
    past_reaches       <= reaches;
    past_selftest_fail <= selftest_fail;
    past_fault_offered <= fault_offered;
    // FAULT records handed over since rst_sys.
    if (rst_sys) fault_records <= 16'd0;
    else if (fault_taken && fault_records != 16'hFFFF) fault_records <= fault_records + 16'd1;
  end

  wire checked = past_valid && !past_rst;
  wire seen_reset = past_valid;

  always_comb begin
    // Power-up: the first edge samples rst_sys (integration requirement).
    m_reset_first : assume (past_valid || rst_sys);
    // Floor, saturation and the +W / -1 step.
    a_count_step : assert (!checked || disc_count == past_exp_next);
    // The fault rises exactly at the edge whose new count reaches the limit
    // or that decides a failed self-test.
    a_fault_rises_exactly : assert (!(checked && !past_fault) || (fault == past_latch));
    a_fault_sticky : assert (!(checked && past_fault) || fault);
    a_cause_on_latch :
    assert (!(checked && past_latch) || fault_cause == {past_selftest_fail, past_reaches});
    // force_safe: the fault latched or latching at this edge.
    a_force_safe :
    assert (!seen_reset || rst_sys || force_safe == (fault || reaches || selftest_fail));
    // One FAULT record per latch.
    a_one_fault_record : assert (!seen_reset || fault_records <= 16'd1);
    a_reset : assert (!(past_valid && past_rst) || (disc_count == 16'd0 && !fault && !m_rec_valid));
  end

endmodule

bind vox_xchk_bucket vox_xchk_bucket_props #(.N_PINS(N_PINS)) u_props (.*);
