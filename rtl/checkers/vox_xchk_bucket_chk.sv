// Bound checker for vox_xchk_bucket: counter steps (+weight saturating, -1
// floor 0) on the counted disagreement, the fault latch at exactly the edge
// whose new count reaches the limit or that decides a failed self-test, no
// release without rst_sys, one FAULT record per latch, MISMATCH only from an
// empty counter, stream rules.

module vox_xchk_bucket_chk #(
    parameter int N_PINS = 16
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
    input logic [      31:0] m_rec_data,
    input logic              mismatch_valid_reg,
    input logic              fault_valid_reg,
    input logic              mismatch_push,
    input logic              fault_latch
);

  `include "vox_xchk_defs.vh"

  localparam int COUNT_MAX = 65535;

  // The counter's next value as the specification states it: a compare is
  // counted as disagreeing when mismatch_any or a flag outside the check
  // mask says so.
  wire pin_flagged = (((diff_o | diff_oe) & ~check_mask) != '0);
  wire disc_seen = mismatch_any || pin_flagged;
  wire [16:0] sum = {1'b0, disc_count} + {9'd0, weight};
  wire [15:0] exp_next = disc_seen ? (sum > 17'(COUNT_MAX) ? 16'hFFFF : sum[15:0]) :
      (disc_count == 16'd0 ? 16'd0 : disc_count - 16'd1);
  wire reaches = (exp_next >= limit);
  wire rec_handshake = m_rec_valid && m_rec_ready;
  // The invariants hold from the first rst_sys on; before it the flops hold
  // their power-up values.
  logic rst_seen = 1'b0;
  always @(posedge clk_sys) if (rst_sys) rst_seen <= 1'b1;
  wire [3:0] rec_type = m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB];

  // Checker-only state: FAULT records made since the last rst_sys.
  int unsigned fault_records = 0;

  always @(posedge clk_sys) begin
    if (rst_sys) fault_records <= 0;
    else if (fault_latch) fault_records <= fault_records + 1;
  end

  a_count_step :
  assert property (@(posedge clk_sys) !rst_sys |=> disc_count == $past(exp_next))
  else $error("bucket: count %0d, expected %0d", disc_count, $past(exp_next));

  // One-expression forms for the formal flow.
  a_latch_when_reached :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      !fault && (reaches || selftest_fail) |=> fault)
  else $error("bucket: new count reached the limit or a self-test failed, fault not latched");

  a_latch_only_when_reached :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      !fault && !(reaches || selftest_fail) |=> !fault)
  else $error("bucket: fault latched with the new count below the limit");

  a_fault_sticky :
  assert property (@(posedge clk_sys) fault && !rst_sys |=> fault)
  else $error("bucket: fault released without rst_sys");

  a_force_safe :
  assert property (@(posedge clk_sys) force_safe == (fault || reaches || selftest_fail))
  else $error("bucket: force_safe=%0b disagrees with the fault decision", force_safe);

  a_cause_kept :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) fault |=> $stable(
      fault_cause
  ))
  else $error("bucket: fault cause changed while latched");

  a_cause_known :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) fault |-> fault_cause != 2'b00)
  else $error("bucket: fault latched without a cause");

  a_level_is_limit_minus_weight :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      limit >= {8'd0, weight} && weight != 8'd0 && fault_level == limit - {8'd0, weight})
  else $error("bucket: limit %0d, weight %0d, level %0d inconsistent", limit, weight, fault_level);

  a_one_fault_record :
  assert property (@(posedge clk_sys) fault_records <= 1)
  else $error("bucket: %0d FAULT records since rst_sys", fault_records);

  a_fault_slot_free_at_latch :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) fault_latch |-> !fault_valid_reg)
  else $error("bucket: FAULT slot full at the latch");

  a_mismatch_from_empty :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      mismatch_push |-> disc_count == 16'd0 && disc_seen && !fault)
  else $error("bucket: MISMATCH record without a first disagreement");

  // Environment rule: in a working block the two paths into the counted
  // disagreement agree.
  a_flags_match_any :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) mismatch_any == pin_flagged)
  else $error("bucket: mismatch_any=%0b but flags say %0b", mismatch_any, pin_flagged);

  // Record stream.
  a_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("bucket: record withdrawn or changed before it was taken");

  a_rec_type :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      m_rec_valid |-> rec_type == EVT_MISMATCH || rec_type == EVT_FAULT)
  else $error("bucket: record of type %0d", rec_type);

  a_mismatch_first :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      mismatch_valid_reg |-> rec_type == EVT_MISMATCH)
  else $error("bucket: FAULT offered while an older MISMATCH waits");

  a_rec_empty_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !m_rec_valid && !fault && disc_count == 16'd0)
  else $error("bucket: not empty after rst_sys");

  a_handshake_known :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) rec_handshake |-> !$isunknown(
      m_rec_data
  ))
  else $error("bucket: unknown record data taken");

endmodule

bind vox_xchk_bucket vox_xchk_bucket_chk #(.N_PINS(N_PINS)) u_bucket_chk (.*);
