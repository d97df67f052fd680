// Bound checker for vox_scan_evt_src: no write while the FIFO is full or in
// reset, one record per Test-Logic-Reset entry however long trst_n is held,
// at most one event a tck edge, record fields, and the lost rule (a
// dropped record is always followed by a written record with lost = 1).

module vox_scan_evt_src_chk #(
    parameter int IR_LEN = 5
) (
    input logic              tck,
    input logic              trst_n,
    input logic              wr_rst,
    input logic [       3:0] tap_state,
    input logic              tap_tlr,
    input logic              tap_tlr_next,
    input logic [IR_LEN-1:0] ir_value,
    input logic              m_wr_valid,
    input logic [      21:0] m_wr_data,
    input logic              wr_full,
    input logic              evt_update_ir,
    input logic              evt_tlr_entry
);

  `include "vox_scan_defs.vh"

  // The design's flops start from random values; properties that depend on
  // them wait until the design has defined them (a first tck edge for the
  // TLR history, a write-side reset for the lost flag).
  logic tck_seen = 1'b0;
  logic wr_rst_seen = 1'b0;

  // Reference event detection, from the ports only.
  // trst_n low since the previous tck rising edge.
  logic ref_trst_pending;
  // tap_tlr at the previous tck rising edge, and Test-Logic-Reset as that
  // edge left the TAP, through trst_n and wr_rst alike.
  logic ref_tlr_prev;
  logic ref_tlr_after;
  // A record was dropped since the last written one: by a full FIFO (cleared
  // by the write-side reset), or while the write side was in reset (cleared
  // only by a written word, or by trst_n asserted in that reset, which also
  // gives it its first value).
  logic ref_lost;
  logic ref_rst_lost;
  logic ref_rst_lost_known = 1'b0;

  wire ref_update_ir = (tap_state == TAP_UPDATE_IR);
  wire ref_tlr_entry = tap_tlr && !(ref_tlr_prev && ref_tlr_after);
  wire ref_event = ref_update_ir || ref_tlr_entry;

  wire rec_kind = m_wr_data[EVT_TCK_KIND_BIT];
  wire rec_lost = m_wr_data[EVT_TCK_LOST_BIT];
  wire [EVT_VALUE_MSB-EVT_VALUE_LSB:0] rec_value = m_wr_data[EVT_VALUE_MSB:EVT_VALUE_LSB];

  always @(posedge tck) tck_seen <= 1'b1;
  always @(posedge tck or posedge wr_rst) if (wr_rst) wr_rst_seen <= 1'b1;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) ref_trst_pending <= 1'b1;
    else ref_trst_pending <= 1'b0;
  end

  always @(posedge tck) begin
    ref_tlr_prev  <= tap_tlr;
    ref_tlr_after <= tap_tlr_next || !trst_n;
  end

  always @(posedge tck or posedge wr_rst) begin
    if (wr_rst) ref_lost <= 1'b0;
    else if (m_wr_valid) ref_lost <= 1'b0;
    else if (ref_event && wr_full) ref_lost <= 1'b1;
  end

  always @(posedge tck) begin
    if (m_wr_valid || (ref_trst_pending && wr_rst)) begin
      ref_rst_lost <= 1'b0;
      ref_rst_lost_known <= 1'b1;
    end else if (ref_event && wr_rst) begin
      ref_rst_lost <= 1'b1;
    end
  end

  a_no_write_full_or_reset :
  assert property (@(posedge tck) !(m_wr_valid && (wr_full || wr_rst)))
  else $error("evt_src: write strobe while wr_full=%0b wr_rst=%0b", wr_full, wr_rst);

  // Input contract from tap_ctrl: tap_tlr is "state is Test-Logic-Reset".
  a_tlr_matches_state :
  assert property (@(posedge tck) disable iff (!trst_n) tap_tlr == (tap_state == TAP_RESET))
  else $error("evt_src: tap_tlr=%0b but tap_state=%h", tap_tlr, tap_state);

  a_one_event_per_edge :
  assert property (@(posedge tck) !(evt_update_ir && evt_tlr_entry))
  else $error("evt_src: Update-IR and Test-Logic-Reset events at one edge");

  a_events_match_reference :
  assert property (@(posedge tck) disable iff (!tck_seen)
      {evt_update_ir, evt_tlr_entry} == {ref_update_ir, ref_tlr_entry})
  else
    $error(
        "evt_src: events update_ir/tlr_entry=%b%b, expected %b%b",
        evt_update_ir,
        evt_tlr_entry,
        ref_update_ir,
        ref_tlr_entry
    );

  // Every event is written unless the FIFO is full or in reset.
  a_write_when_event :
  assert property (@(posedge tck) disable iff (!tck_seen)
      m_wr_valid == (ref_event && !wr_full && !wr_rst))
  else
    $error(
        "evt_src: m_wr_valid=%0b with event=%0b wr_full=%0b wr_rst=%0b",
        m_wr_valid,
        ref_event,
        wr_full,
        wr_rst
    );

  a_record_fields :
  assert property (@(posedge tck) disable iff (!tck_seen) m_wr_valid |->
      (ref_tlr_entry ? (rec_kind == EVT_TCK_KIND_TAP_RESET &&
       rec_value == (ref_trst_pending ? RESET_CAUSE_TRST : RESET_CAUSE_TMS)) :
       (rec_kind == EVT_TCK_KIND_UPDATE_IR && rec_value == 20'(ir_value))))
  else $error("evt_src: bad word %h (tap_state=%h ir_value=%h)", m_wr_data, tap_state, ir_value);

  a_lost_bit :
  assert property (@(posedge tck) disable iff (wr_rst || !wr_rst_seen || !ref_rst_lost_known)
      m_wr_valid |-> rec_lost == (ref_lost || ref_rst_lost))
  else
    $error(
        "evt_src: word %h has lost=%0b, expected %0b (full %0b, in reset %0b)",
        m_wr_data,
        rec_lost,
        ref_lost || ref_rst_lost,
        ref_lost,
        ref_rst_lost
    );

endmodule

bind vox_scan_evt_src vox_scan_evt_src_chk #(.IR_LEN(IR_LEN)) u_evt_src_chk (.*);
