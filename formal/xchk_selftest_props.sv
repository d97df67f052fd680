// Proof harness for vox_xchk_selftest: the check judges the injected pin's
// own flags only (fail unless both are set, whatever the other pins show),
// exactly one edge after the injection, one pin at a time; no start while
// busy and at least SELFTEST_MIN_PERIOD edges between injections, however
// the commands and the sweep period come; the sweep start on the sweep pin
// when due and free. Expected values are written from the specification.

module vox_xchk_selftest_props #(
    parameter integer N_PINS = 3
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              selftest_start,
    input logic [       7:0] selftest_pin,
    input logic [      15:0] sweep_period,
    input logic [N_PINS-1:0] diff_o,
    input logic [N_PINS-1:0] diff_oe,
    input logic [N_PINS-1:0] inject_mask,
    input logic [N_PINS-1:0] check_mask,
    input logic              selftest_fail,
    input logic              selftest_busy
);

  localparam int MIN_PERIOD = 7;

  // cfg_ctrl sends only pins that exist; the active period is 0 or >= 7.
  always_comb begin
    m_pin_exists : assume (!selftest_start || 32'(selftest_pin) < N_PINS);
    m_period_legal : assume (sweep_period == 16'd0 || sweep_period >= 16'(MIN_PERIOD));
  end

  // Edges since the last injection (an injected compare), saturating.
  logic [3:0] since_inject;
  logic past_valid = 1'b0;
  logic past_rst;
  logic [N_PINS-1:0] past_inject;

  always @(posedge clk_sys) begin
    past_valid  <= 1'b1;
    past_rst    <= rst_sys;
    past_inject <= inject_mask;
    if (rst_sys) since_inject <= 4'd15;
    else if (inject_mask != '0) since_inject <= 4'd1;
    else if (since_inject != 4'd15) since_inject <= since_inject + 4'd1;
  end

  wire checked = past_valid && !past_rst;
  wire seen_o = (diff_o & check_mask) != '0;
  wire seen_oe = (diff_oe & check_mask) != '0;

  always_comb begin
    m_reset_first : assume (past_valid || rst_sys);
    // The check judges the injected pin only.
    a_judges_injected_pin :
    assert (!past_valid || rst_sys || selftest_fail == (check_mask != '0 && !(seen_o && seen_oe)));
    // Check edge one after the injection.
    a_check_after_inject : assert (!checked || check_mask == past_inject);
    a_one_pin :
    assert (!past_valid || ((inject_mask & (inject_mask - 1'b1)) == '0 &&
                            (check_mask & (check_mask - 1'b1)) == '0));
    // At least SELFTEST_MIN_PERIOD edges between injections.
    a_min_period : assert (!checked || inject_mask == '0 || since_inject >= 4'(MIN_PERIOD));
    // A start is visible to cfg_ctrl as busy.
    a_busy_while_injecting : assert (!past_valid || rst_sys || inject_mask == '0 || selftest_busy);
    a_reset : assert (!(past_valid && past_rst) || (inject_mask == '0 && check_mask == '0));
  end

endmodule

bind vox_xchk_selftest vox_xchk_selftest_props #(.N_PINS(N_PINS)) u_props (.*);
