// Event source: turns Update-IR exits and Test-Logic-Reset entries into
// event FIFO words (kind, lost, value). TCK cannot be held back, so a word
// that meets a full FIFO, or its write side in reset, is dropped and the next
// written word carries lost.

module vox_scan_evt_src #(
    parameter integer IR_LEN = 5
) (
    input  wire              tck,
    input  wire              trst_n,
    input  wire              wr_rst,
    input  wire [       3:0] tap_state,
    input  wire              tap_tlr,
    input  wire              tap_tlr_next,
    input  wire [IR_LEN-1:0] ir_value,
    output wire              m_wr_valid,
    output wire [      21:0] m_wr_data,
    input  wire              wr_full
);

  `include "vox_scan_defs.vh"

  localparam integer EVT_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;

  // Set asynchronously by trst_n and cleared by every tck rising edge once
  // trst_n is high: at an edge it says trst_n was asserted since the previous
  // edge, which names the cause of a Test-Logic-Reset entry.
  reg trst_flag_reg;
  // Two views of the TAP before this edge, neither touched by trst_n or the
  // write-side reset: they keep the TAP's history through both, and are
  // defined from the first tck edge, while the write side is still in reset.
  // tlr_prev_reg: tap_tlr as sampled at the previous rising edge, which sees
  // an entry by TMS one edge after it.
  // tlr_after_reg: Test-Logic-Reset as the previous rising edge left the TAP
  // (its next state, or reset if trst_n was low at that edge); it sees an
  // entry by trst_n even in the cycle after the TAP left reset. While tck
  // runs trst_n changes with tms timing, so its level at an edge is sampled
  // like tms; trst_flag_reg cannot stand in for it, since it also holds a
  // trst_n released before that edge, when the TAP leaves reset.
  reg tlr_prev_reg;
  reg tlr_after_reg;
  // Sticky drop flag of words refused by a full FIFO. Reset by the FIFO's
  // write-side reset, which comes from rst_sys: rst_sys clears the words the
  // FIFO holds and this flag with them.
  reg lost_reg;
  reg lost_next;
  // Sticky drop flag of words refused while the write side is in reset. No
  // reset can clear it, as every word refused in reset must still set it;
  // it is cleared by the next written word, and at an edge that sees trst_n
  // asserted in that reset (trst_n and rst_sys together reset the whole
  // event path, as at power-up, where this gives it its first value).
  reg rst_lost_reg;
  reg rst_lost_next;

  wire [EVT_VALUE_WIDTH-1:0] ir_value_ext;
  reg [EVT_VALUE_WIDTH-1:0] evt_value;
  reg evt_kind;

  // Both events cannot coincide: Update-IR is not Test-Logic-Reset.
  wire evt_update_ir = (tap_state == TAP_UPDATE_IR);
  wire evt_tlr_entry = tap_tlr & ~(tlr_prev_reg & tlr_after_reg);
  wire evt_any = evt_update_ir | evt_tlr_entry;

  // A word that meets the write side in reset is refused and reported as
  // lost in the next written word, as on a full FIFO. The FIFO reads as full
  // then too; wr_rst also gates the write here so that the rule does not
  // depend on that.
  wire wr_accept = evt_any & ~wr_full & ~wr_rst;
  wire wr_drop = evt_any & wr_full & ~wr_rst;
  wire wr_drop_in_reset = evt_any & wr_rst;
  // trst_n asserted since the previous edge while the write side is in reset.
  // The only event at such an edge is the Test-Logic-Reset entry trst_n made.
  wire full_reset = trst_flag_reg & wr_rst;

  // The record value holds the whole IR.
  generate
    if (IR_LEN < 1 || IR_LEN > EVT_VALUE_WIDTH) begin : g_bad_ir_len
      vox_scan_param_error_ir_len_must_fit_record_value u_param_error ();
    end
    if (IR_LEN < EVT_VALUE_WIDTH) begin : g_ir_pad
      assign ir_value_ext = {{(EVT_VALUE_WIDTH - IR_LEN) {1'b0}}, ir_value};
    end else begin : g_ir_full
      assign ir_value_ext = ir_value;
    end
  endgenerate

  always @(*) begin
    if (evt_tlr_entry) begin
      evt_kind  = EVT_TCK_KIND_TAP_RESET;
      evt_value = trst_flag_reg ? RESET_CAUSE_TRST : RESET_CAUSE_TMS;
    end else begin
      evt_kind  = EVT_TCK_KIND_UPDATE_IR;
      evt_value = ir_value_ext;
    end
  end

  always @(*) begin
    lost_next = lost_reg;
    if (wr_accept) begin
      lost_next = 1'b0;
    end else if (wr_drop) begin
      lost_next = 1'b1;
    end
  end

  always @(*) begin
    rst_lost_next = rst_lost_reg;
    if (wr_accept || full_reset) begin
      rst_lost_next = 1'b0;
    end else if (wr_drop_in_reset) begin
      rst_lost_next = 1'b1;
    end
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      trst_flag_reg <= 1'b1;
    end else begin
      trst_flag_reg <= 1'b0;
    end
  end

  always @(posedge tck) begin
    tlr_prev_reg  <= tap_tlr;
    tlr_after_reg <= tap_tlr_next | ~trst_n;
    rst_lost_reg  <= rst_lost_next;
  end

  always @(posedge tck or posedge wr_rst) begin
    if (wr_rst) begin
      lost_reg <= 1'b0;
    end else begin
      lost_reg <= lost_next;
    end
  end

  assign m_wr_valid = wr_accept;
  // Only the TCK-side fields are written; the record's type and tag are
  // built on the clk_sys side (evt_fifo).
  assign m_wr_data  = {evt_kind, lost_reg | rst_lost_reg, evt_value};

endmodule
