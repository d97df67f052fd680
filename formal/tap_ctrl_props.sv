// Proof harness for vox_scan_tap_ctrl: the next-state table of IEEE 1149.1,
// reset by five TMS = 1 edges, trst_n forcing Test-Logic-Reset, the
// registered Test-Logic-Reset level and the activity toggle.

module vox_scan_tap_ctrl_props (
    input logic       tck,
    input logic       trst_n,
    input logic       tms,
    input logic [3:0] state,
    input logic       tlr,
    input logic       tlr_next,
    input logic       capture_dr,
    input logic       shift_dr,
    input logic       update_dr,
    input logic       capture_ir,
    input logic       shift_ir,
    input logic       update_ir,
    input logic       tck_activity
);

  // State codes of the standard, typed in from the specification's table.
  localparam logic [3:0] S_EXIT2_DR = 4'h0;
  localparam logic [3:0] S_EXIT1_DR = 4'h1;
  localparam logic [3:0] S_SHIFT_DR = 4'h2;
  localparam logic [3:0] S_PAUSE_DR = 4'h3;
  localparam logic [3:0] S_SELECT_IR = 4'h4;
  localparam logic [3:0] S_UPDATE_DR = 4'h5;
  localparam logic [3:0] S_CAPTURE_DR = 4'h6;
  localparam logic [3:0] S_SELECT_DR = 4'h7;
  localparam logic [3:0] S_EXIT2_IR = 4'h8;
  localparam logic [3:0] S_EXIT1_IR = 4'h9;
  localparam logic [3:0] S_SHIFT_IR = 4'hA;
  localparam logic [3:0] S_PAUSE_IR = 4'hB;
  localparam logic [3:0] S_RUN_IDLE = 4'hC;
  localparam logic [3:0] S_UPDATE_IR = 4'hD;
  localparam logic [3:0] S_CAPTURE_IR = 4'hE;
  localparam logic [3:0] S_TLR = 4'hF;
  localparam int TMS_RESET_EDGES = 5;

  // The specification's next-state table, one row per state: {tms = 0, tms = 1}.
  function automatic logic [3:0] table_next(input logic [3:0] from, input logic tms_value);
    logic [7:0] row;
    case (from)
      S_TLR:        row = {S_RUN_IDLE, S_TLR};
      S_RUN_IDLE:   row = {S_RUN_IDLE, S_SELECT_DR};
      S_SELECT_DR:  row = {S_CAPTURE_DR, S_SELECT_IR};
      S_CAPTURE_DR: row = {S_SHIFT_DR, S_EXIT1_DR};
      S_SHIFT_DR:   row = {S_SHIFT_DR, S_EXIT1_DR};
      S_EXIT1_DR:   row = {S_PAUSE_DR, S_UPDATE_DR};
      S_PAUSE_DR:   row = {S_PAUSE_DR, S_EXIT2_DR};
      S_EXIT2_DR:   row = {S_SHIFT_DR, S_UPDATE_DR};
      S_UPDATE_DR:  row = {S_RUN_IDLE, S_SELECT_DR};
      S_SELECT_IR:  row = {S_CAPTURE_IR, S_TLR};
      S_CAPTURE_IR: row = {S_SHIFT_IR, S_EXIT1_IR};
      S_SHIFT_IR:   row = {S_SHIFT_IR, S_EXIT1_IR};
      S_EXIT1_IR:   row = {S_PAUSE_IR, S_UPDATE_IR};
      S_PAUSE_IR:   row = {S_PAUSE_IR, S_EXIT2_IR};
      S_EXIT2_IR:   row = {S_SHIFT_IR, S_UPDATE_IR};
      default:      row = {S_RUN_IDLE, S_SELECT_DR};  // Update-IR
    endcase
    return tms_value ? row[3:0] : row[7:4];
  endfunction

  // Harness bookkeeping on the tck rising edge; the model has one step per
  // edge and trst_n as a free input between edges.
  logic                       past_valid = 1'b0;
  logic                       past_trst_n;
  logic                       past_tms;
  logic [                3:0] past_state;
  logic                       past_activity;
  logic [TMS_RESET_EDGES-1:0] tms_history;
  logic [                2:0] edges_seen = 3'd0;

  always @(posedge tck) begin
    past_valid    <= 1'b1;
    past_trst_n   <= trst_n;
    past_tms      <= tms;
    past_state    <= state;
    past_activity <= tck_activity;
    tms_history   <= {tms_history[TMS_RESET_EDGES-2:0], tms};
    if (edges_seen != TMS_RESET_EDGES[2:0]) edges_seen <= edges_seen + 3'd1;
  end

  // Every edge with trst_n high follows the table, from any state.
  a_next_state_table :
  assert property (@(posedge tck) !(past_valid && past_trst_n && trst_n) || state == table_next(
      past_state, past_tms
  ));

  // An edge while trst_n was low leaves the TAP in Test-Logic-Reset.
  a_trst_edge_resets :
  assert property (@(posedge tck) !(past_valid && !past_trst_n) || state == S_TLR);

  a_five_tms_reset :
  assert property (@(posedge tck) !(edges_seen == TMS_RESET_EDGES[2:0] && (&tms_history)) ||
                   (state == S_TLR && tlr));

  always_comb begin
    // trst_n acts at once, without a tck edge.
    a_trst_forces_reset : assert (trst_n || (state == S_TLR && tlr && !tck_activity));
    // After one edge, or under trst_n, the registered level is the decode.
    a_tlr_is_state : assert (!(past_valid || !trst_n) || tlr == (state == S_TLR));
    a_tlr_next_decode : assert (tlr_next == (table_next(state, tms) == S_TLR));
    a_decodes :
    assert (capture_dr == (state == S_CAPTURE_DR) && shift_dr == (state == S_SHIFT_DR) &&
            update_dr == (state == S_UPDATE_DR) && capture_ir == (state == S_CAPTURE_IR) &&
            shift_ir == (state == S_SHIFT_IR) && update_ir == (state == S_UPDATE_IR));
  end

  a_activity_toggles :
  assert property (@(posedge tck) !(past_valid && past_trst_n && trst_n) ||
                   tck_activity != past_activity);

endmodule

bind vox_scan_tap_ctrl vox_scan_tap_ctrl_props u_props (.*);
