// Bound checker for vox_xchk_selftest: one injected pin at a time, decoded
// from the started pin, at most one injection a SELFTEST_PERIOD; the check one edge after the injection; pass exactly
// when only the injected pin is flagged on o and oe; result records.

module vox_xchk_selftest_chk #(
    parameter int N_PINS = 16
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic              selftest_start,
    input logic [       7:0] selftest_pin,
    input logic [N_PINS-1:0] diff_o,
    input logic [N_PINS-1:0] diff_oe,
    input logic [N_PINS-1:0] inject_mask,
    input logic [N_PINS-1:0] check_mask,
    input logic              selftest_fail,
    input logic              selftest_busy,
    input logic              m_rec_valid,
    input logic              m_rec_ready,
    input logic [      31:0] m_rec_data,
    input logic              check_valid_reg,
    input logic [       7:0] check_pin_reg,
    input logic              result_push
);

  `include "vox_xchk_defs.vh"

  wire [N_PINS-1:0] start_onehot = selftest_start ? (N_PINS'(1) << selftest_pin) : '0;
  wire exact = ((diff_o & check_mask) == check_mask) && ((diff_oe & check_mask) == check_mask) &&
      (((diff_o | diff_oe) & ~check_mask) == '0) && (check_mask != '0);
  wire [3:0] rec_type = m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB];

  // Self-test rate: no start while busy, and so at most one injected
  // compare in every SELFTEST_PERIOD edges.
  int unsigned since_inject = SELFTEST_PERIOD;

  always @(posedge clk_sys) begin
    if (rst_sys) since_inject <= SELFTEST_PERIOD;
    else if (inject_mask != '0) since_inject <= 1;
    else if (since_inject < SELFTEST_PERIOD) since_inject <= since_inject + 1;
  end

  a_no_start_while_busy :
  assert property (@(posedge clk_sys) disable iff (rst_sys) selftest_busy |-> !selftest_start)
  else $error("selftest: started while a self-test runs or cools down");

  a_inject_rate :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      inject_mask != '0 |-> since_inject >= SELFTEST_PERIOD)
  else $error("selftest: injected %0d edges after the previous injection", since_inject);

  a_start_pin_exists :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      selftest_start |-> 32'(selftest_pin) < N_PINS)
  else $error("selftest: started on pin %0d of %0d", selftest_pin, N_PINS);

  a_inject_decoded :
  assert property (@(posedge clk_sys) !rst_sys |=> inject_mask == $past(start_onehot))
  else $error("selftest: inject mask %h is not the started pin", inject_mask);

  a_check_follows_inject :
  assert property (@(posedge clk_sys) !rst_sys |=> check_mask == $past(inject_mask))
  else $error("selftest: check mask is not the previous edge's inject mask");

  a_one_pin :
  assert property (@(posedge clk_sys) disable iff (rst_sys) $onehot0(
      inject_mask
  ) && $onehot0(
      check_mask
  ))
  else $error("selftest: more than one pin in a mask");

  a_check_mask_valid :
  assert property (@(posedge clk_sys) disable iff (rst_sys) check_valid_reg == (check_mask != '0))
  else $error("selftest: check valid %0b with mask %h", check_valid_reg, check_mask);

  a_fail_exactly :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      selftest_fail == (check_valid_reg && !exact))
  else $error("selftest: fail=%0b but the check saw exact=%0b", selftest_fail, exact);

  a_result_record :
  assert property (@(posedge clk_sys) disable iff (rst_sys) result_push |=>
      m_rec_valid && rec_type == ($past(
      exact
  ) ? EVT_SELFTEST_PASS : EVT_SELFTEST_FAIL) && m_rec_data[RECORD_PIN_MSB:RECORD_PIN_LSB] == $past(
      check_pin_reg
  ))
  else $error("selftest: result record %h does not match the check", m_rec_data);

  a_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("selftest: record withdrawn or changed before it was taken");

  a_rec_type :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid |-> rec_type == EVT_SELFTEST_PASS || rec_type == EVT_SELFTEST_FAIL)
  else $error("selftest: record of type %0d", rec_type);

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys |=>
      inject_mask == '0 && check_mask == '0 && !m_rec_valid && !selftest_fail)
  else $error("selftest: not idle after rst_sys");

endmodule

bind vox_xchk_selftest vox_xchk_selftest_chk #(.N_PINS(N_PINS)) u_selftest_chk (.*);
