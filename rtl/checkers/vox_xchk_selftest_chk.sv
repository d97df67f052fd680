// Bound checker for vox_xchk_selftest: a model of the injector's sharing
// (busy, sweep due, sweep pin) gives the expected start and pin of every
// injection; one pin at a time, at most one injection a SELFTEST_MIN_PERIOD;
// the check one edge after the injection, judged on the injected pin only;
// result and SWEEP records, the sweep count, stream rules.

module vox_xchk_selftest_chk #(
    parameter int N_PINS = 16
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
    input logic              selftest_busy,
    input logic [      19:0] sweep_count,
    input logic              m_rec_valid,
    input logic              m_rec_ready,
    input logic [      31:0] m_rec_data,
    input logic              check_valid_reg,
    input logic [       7:0] check_pin_reg,
    input logic              result_push,
    input logic              result_drop,
    input logic [      31:0] result_data_reg,
    input logic              sweep_push,
    input logic              sweep_drop,
    input logic [      31:0] sweep_data_reg
);

  `include "vox_xchk_defs.vh"

  localparam int WAIT_MAX = 65535;
  // Busy in the cycles before edges s + 1 .. s + 6 after a start at edge s.
  localparam int BUSY_EDGES = SELFTEST_COOLDOWN + 2;

  // The invariants hold from the first rst_sys on.
  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;

  // ------------------------------------------------------------ model
  // The injector's sharing as the specification states it, from the unit's
  // inputs only.
  int unsigned m_busy_left = 0;
  int unsigned m_wait = 1;
  int unsigned m_sweep_pin = 0;
  int unsigned m_inject_pin = 0;
  logic m_inject_valid = 1'b0;
  logic m_inject_sweep = 1'b0;
  int unsigned m_check_pin = 0;
  logic m_check_valid = 1'b0;
  logic m_check_sweep = 1'b0;

  wire m_busy = (m_busy_left != 0);
  wire m_due = (sweep_period != 16'd0) && (m_wait >= 32'(sweep_period));
  wire m_sweep_start = m_due && !m_busy;
  wire m_command_start = selftest_start && !m_busy && !m_due;
  wire m_start = m_sweep_start || m_command_start;
  wire [31:0] m_start_pin = m_sweep_start ? m_sweep_pin : 32'(selftest_pin);
  wire [N_PINS-1:0] m_start_onehot = m_start ? (N_PINS'(1) << m_start_pin) : '0;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      m_busy_left <= 0;
      m_wait <= 1;
      m_sweep_pin <= 0;
      m_inject_valid <= 1'b0;
      m_inject_sweep <= 1'b0;
      m_inject_pin <= 0;
      m_check_valid <= 1'b0;
      m_check_sweep <= 1'b0;
      m_check_pin <= 0;
    end else begin
      if (m_start) m_busy_left <= BUSY_EDGES;
      else if (m_busy_left != 0) m_busy_left <= m_busy_left - 1;
      if (m_sweep_start) m_wait <= 1;
      else if (m_wait < WAIT_MAX) m_wait <= m_wait + 1;
      if (m_sweep_start) m_sweep_pin <= (m_sweep_pin == N_PINS - 1) ? 0 : m_sweep_pin + 1;
      m_inject_valid <= m_start;
      m_inject_sweep <= m_sweep_start;
      m_inject_pin <= m_start_pin;
      m_check_valid <= m_inject_valid;
      m_check_sweep <= m_inject_sweep;
      m_check_pin <= m_inject_pin;
    end
  end

  // The check as the specification states it: the injected pin flagged on
  // o and oe; the other pins are not judged.
  wire own_pass = ((diff_o & check_mask) != '0) && ((diff_oe & check_mask) != '0);
  wire sweep_completes = m_check_valid && m_check_sweep && (m_check_pin == N_PINS - 1);
  wire result_expected = m_check_valid && (!m_check_sweep || !own_pass);
  wire [3:0] rec_type = m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB];

  // Checker-only count of injections, for the rate bound.
  int unsigned since_inject = SELFTEST_MIN_PERIOD;

  always @(posedge clk_sys) begin
    if (rst_sys) since_inject <= SELFTEST_MIN_PERIOD;
    else if (inject_mask != '0) since_inject <= 1;
    else if (since_inject < SELFTEST_MIN_PERIOD) since_inject <= since_inject + 1;
  end

  // ------------------------------------------------------------ sharing
  // Environment rule: cfg_ctrl starts a self-test only when not busy.
  a_no_start_while_busy :
  assert property (@(posedge clk_sys) disable iff (rst_sys) selftest_busy |-> !selftest_start)
  else $error("selftest: started while a self-test runs, cools down or the sweep is due");

  a_busy_model :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      selftest_busy == (m_busy || m_due))
  else $error("selftest: busy=%0b, model busy=%0b due=%0b", selftest_busy, m_busy, m_due);

  a_inject_rate :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      inject_mask != '0 |-> since_inject >= SELFTEST_MIN_PERIOD)
  else $error("selftest: injected %0d edges after the previous injection", since_inject);

  a_start_pin_exists :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      selftest_start |-> 32'(selftest_pin) < N_PINS)
  else $error("selftest: started on pin %0d of %0d", selftest_pin, N_PINS);

  a_inject_decoded :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys |=> inject_mask == $past(
      m_start_onehot
  ))
  else $error("selftest: inject mask %h is not the model's start", inject_mask);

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

  a_check_pin_model :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      check_valid_reg == m_check_valid && (!m_check_valid || 32'(check_pin_reg) == m_check_pin))
  else $error("selftest: check of pin %0d, model pin %0d", check_pin_reg, m_check_pin);

  // ------------------------------------------------------------ check
  a_fail_exactly :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      selftest_fail == (check_valid_reg && !own_pass))
  else
    $error("selftest: fail=%0b but the injected pin's flags say pass=%0b", selftest_fail, own_pass);

  // ------------------------------------------------------------ records
  a_result_when_expected :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      (result_push || result_drop) == result_expected)
  else
    $error(
        "selftest: result record made=%0b, expected=%0b",
        result_push || result_drop,
        result_expected
    );

  a_result_record :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      result_push |=> result_data_reg[EVT_TYPE_MSB:EVT_TYPE_LSB] == ($past(
      own_pass
  ) ? EVT_SELFTEST_PASS : EVT_SELFTEST_FAIL) &&
      result_data_reg[RECORD_PIN_MSB:RECORD_PIN_LSB] == $past(
      check_pin_reg
  ) && result_data_reg[SELFTEST_SWEEP_BIT] == $past(
      m_check_sweep
  ))
  else $error("selftest: result record %h does not match the check", result_data_reg);

  a_sweep_when_expected :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      (sweep_push || sweep_drop) == sweep_completes)
  else
    $error(
        "selftest: SWEEP record made=%0b, sweep completed=%0b",
        sweep_push || sweep_drop,
        sweep_completes
    );

  a_sweep_count :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) !rst_sys |=> sweep_count == $past(
      sweep_count
  ) + 20'($past(
      sweep_completes
  )))
  else $error("selftest: sweep count %0d after %0d", sweep_count, $past(sweep_count));

  a_sweep_record :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      sweep_push |=> sweep_data_reg[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_SWEEP &&
      sweep_data_reg[EVT_VALUE_MSB:EVT_VALUE_LSB] == sweep_count &&
      sweep_data_reg[EVT_TAG_MSB:EVT_TAG_LSB+1] == '0)
  else $error("selftest: SWEEP record %h, count %0d", sweep_data_reg, sweep_count);

  a_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("selftest: record withdrawn or changed before it was taken");

  a_rec_type :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_rec_valid |->
      rec_type == EVT_SELFTEST_PASS || rec_type == EVT_SELFTEST_FAIL || rec_type == EVT_SWEEP)
  else $error("selftest: record of type %0d", rec_type);

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys |=>
      inject_mask == '0 && check_mask == '0 && !m_rec_valid && !selftest_fail && sweep_count == '0)
  else $error("selftest: not idle after rst_sys");

endmodule

bind vox_xchk_selftest vox_xchk_selftest_chk #(.N_PINS(N_PINS)) u_selftest_chk (.*);
