// Event source: turns Update-IR exits and Test-Logic-Reset entries into
// event records for the event FIFO. TCK cannot be held back, so a record that
// meets a full FIFO is dropped and the next written record carries lost = 1.

module vox_scan_evt_src #(
    parameter integer IR_LEN = 5
) (
    input  wire              tck,
    input  wire              trst_n,
    input  wire              wr_rst,
    input  wire [       3:0] tap_state,
    input  wire              tap_tlr,
    input  wire [IR_LEN-1:0] ir_value,
    output wire              m_wr_valid,
    output wire [      31:0] m_wr_data,
    input  wire              wr_full
);

  // The shared constants file declares every project constant as a
  // localparam of the including module; most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "vox_scan_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EVT_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer EVT_TAG_WIDTH = EVT_TAG_MSB - EVT_TAG_LSB + 1;

  // Set asynchronously by trst_n, so that a reset entered with TCK stopped is
  // still reported; the next tck rising edge reports it and clears the flag.
  reg trst_flag_reg;
  // tap_tlr as seen at the previous tck rising edge. Set by trst_n as well, so
  // that a trst_n entry looks like "already in Test-Logic-Reset" and makes no
  // second record with the TMS cause.
  reg tlr_prev_reg;
  // Sticky drop flag. Reset by the FIFO's write-side reset, which comes from
  // rst_sys: rst_sys clears the whole event path, and nothing is reported lost
  // across it.
  reg lost_reg;
  reg lost_next;

  wire [EVT_VALUE_WIDTH-1:0] ir_value_ext;
  reg [EVT_VALUE_WIDTH-1:0] evt_value;
  reg [3:0] evt_type;

  // At most one of these is set at any tck rising edge:
  // * evt_update_ir needs tap_state == Update-IR, hence tap_tlr == 0, while
  //   evt_tms_reset needs tap_tlr == 1.
  // * evt_trst needs trst_flag_reg == 1. Only trst_n sets it, and trst_n also
  //   forces the TAP into Test-Logic-Reset and sets tlr_prev_reg; the TAP
  //   cannot leave Test-Logic-Reset without a tck rising edge, and that edge
  //   clears the flag. So at an edge with the flag set, tap_state is
  //   Test-Logic-Reset (no evt_update_ir) and tlr_prev_reg is 1 (no
  //   evt_tms_reset).
  wire evt_update_ir = (tap_state == TAP_UPDATE_IR);
  wire evt_tms_reset = tap_tlr & ~tlr_prev_reg;
  wire evt_trst = trst_flag_reg;
  wire evt_any = evt_update_ir | evt_tms_reset | evt_trst;

  // While the write side is in reset nothing is written and nothing is lost.
  wire wr_accept = evt_any & ~wr_full & ~wr_rst;
  wire wr_drop = evt_any & wr_full & ~wr_rst;

  generate
    if (IR_LEN < EVT_VALUE_WIDTH) begin : g_ir_pad
      assign ir_value_ext = {{(EVT_VALUE_WIDTH - IR_LEN) {1'b0}}, ir_value};
    end else begin : g_ir_full
      assign ir_value_ext = ir_value;
    end
  endgenerate

  always @(*) begin
    if (evt_trst) begin
      evt_type  = EVT_TAP_RESET;
      evt_value = RESET_CAUSE_TRST;
    end else if (evt_tms_reset) begin
      evt_type  = EVT_TAP_RESET;
      evt_value = RESET_CAUSE_TMS;
    end else begin
      evt_type  = EVT_UPDATE_IR;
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

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      trst_flag_reg <= 1'b1;
      tlr_prev_reg  <= 1'b1;
    end else begin
      trst_flag_reg <= 1'b0;
      tlr_prev_reg  <= tap_tlr;
    end
  end

  always @(posedge tck or posedge wr_rst) begin
    if (wr_rst) begin
      lost_reg <= 1'b0;
    end else begin
      lost_reg <= lost_next;
    end
  end

  assign m_wr_valid = wr_accept;
  assign m_wr_data  = {evt_type, lost_reg, {EVT_TAG_WIDTH{1'b0}}, evt_value};

endmodule
