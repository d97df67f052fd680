// Bound checker for vox_scan_tap_ctrl: registered Test-Logic-Reset level,
// state decodes, the five-TMS reset path, trst_n and the activity toggle.

module vox_scan_tap_ctrl_chk (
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

  `include "vox_scan_defs.vh"

  localparam int TMS_RESET_EDGES = 5;

  // Rising edges seen since time 0, saturating: properties that look back
  // wait until that history exists.
  int unsigned rise_count = 0;
  // Set by trst_n and cleared by the next rising edge with trst_n high:
  // sampled at a rising edge it says trst_n was low since the previous one.
  logic trst_since_rise = 1'b1;

  // tms at the last five rising edges, newest in bit 0.
  logic [TMS_RESET_EDGES-1:0] tms_history;
  // tck_activity and trst_since_rise as they were just before the last
  // rising edge.
  logic activity_before_last_rise;
  logic trst_before_last_rise;
  logic [3:0] state_before_last_rise;

  always @(posedge tck) begin
    if (rise_count < TMS_RESET_EDGES) rise_count <= rise_count + 1;
    tms_history <= {tms_history[TMS_RESET_EDGES-2:0], tms};
    activity_before_last_rise <= tck_activity;
    trst_before_last_rise <= trst_since_rise;
    state_before_last_rise <= state;
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) trst_since_rise <= 1'b1;
    else trst_since_rise <= 1'b0;
  end

  // From any state, even an unreset one, tlr_reg is loaded from the same
  // next state as state_reg, so one rising edge makes the two agree.
  a_tlr_matches_state_rise :
  assert property (@(posedge tck) (rise_count >= 1 || !trst_n) |-> tlr == (state == TAP_RESET))
  else $error("tap_ctrl: tlr=%0b but state=%h at tck rise", tlr, state);

  a_tlr_matches_state_fall :
  assert property (@(negedge tck) (rise_count >= 1 || !trst_n) |-> tlr == (state == TAP_RESET))
  else $error("tap_ctrl: tlr=%0b but state=%h at tck fall", tlr, state);

  a_decodes_match_state :
  assert property (@(posedge tck) capture_dr == (state == TAP_CAPTURE_DR) &&
                   shift_dr == (state == TAP_SHIFT_DR) && update_dr == (state == TAP_UPDATE_DR) &&
                   capture_ir == (state == TAP_CAPTURE_IR) && shift_ir == (state == TAP_SHIFT_IR) &&
                   update_ir == (state == TAP_UPDATE_IR))
  else
    $error(
        "tap_ctrl: decodes cdr=%0b sdr=%0b udr=%0b cir=%0b sir=%0b uir=%0b do not match state=%h",
        capture_dr,
        shift_dr,
        update_dr,
        capture_ir,
        shift_ir,
        update_ir,
        state
    );

  a_decodes_at_most_one_rise :
  assert property (@(posedge tck) $onehot0(
      {capture_dr, shift_dr, update_dr, capture_ir, shift_ir, update_ir}
  ))
  else $error("tap_ctrl: more than one capture/shift/update decode set, state=%h", state);

  a_decodes_at_most_one_fall :
  assert property (@(negedge tck) $onehot0(
      {capture_dr, shift_dr, update_dr, capture_ir, shift_ir, update_ir}
  ))
  else $error("tap_ctrl: more than one capture/shift/update decode set, state=%h", state);

  // Five rising edges with tms = 1 reach Test-Logic-Reset from any state; a
  // trst_n inside the window ends there too.
  a_five_tms_reset :
  assert property (@(posedge tck)
      (rise_count >= TMS_RESET_EDGES) && (&tms_history) |-> state == TAP_RESET && tlr)
  else $error("tap_ctrl: five tms=1 rising edges ended in state=%h tlr=%0b", state, tlr);

  a_trst_forces_reset_rise :
  assert property (@(posedge tck) !trst_n |-> state == TAP_RESET && tlr && !tck_activity)
  else $error("tap_ctrl: trst_n low but state=%h tlr=%0b activity=%0b", state, tlr, tck_activity);

  a_trst_forces_reset_fall :
  assert property (@(negedge tck) !trst_n |-> state == TAP_RESET && tlr && !tck_activity)
  else $error("tap_ctrl: trst_n low but state=%h tlr=%0b activity=%0b", state, tlr, tck_activity);

  // Sampled just before trst_n releases: holds whether or not tck ran.
  a_trst_release_in_reset :
  assert property (@(posedge trst_n) state == TAP_RESET && tlr && !tck_activity)
  else
    $error(
        "tap_ctrl: trst_n released with state=%h tlr=%0b activity=%0b", state, tlr, tck_activity
    );

  a_activity_toggles :
  assert property (@(posedge tck) disable iff (!trst_n)
      (rise_count >= 2) && !trst_since_rise && !trst_before_last_rise |->
      tck_activity != activity_before_last_rise)
  else $error("tap_ctrl: tck_activity did not toggle on a tck rising edge");

  // Only two transitions lead into Test-Logic-Reset: TMS = 1 in
  // Test-Logic-Reset and in Select-IR-Scan.
  a_tlr_next_decode :
  assert property (@(posedge tck) tlr_next == (tms && (state == TAP_RESET || state == TAP_SELECT_IR)))
  else $error("tap_ctrl: tlr_next=%0b in state %h with tms=%0b", tlr_next, state, tms);

  // What tlr_next announces is what the edge does, unless trst_n intervened.
  a_tlr_follows_tlr_next :
  assert property (@(posedge tck) rise_count >= 1 |=> trst_since_rise || tlr == $past(tlr_next))
  else $error("tap_ctrl: tlr=%0b after an edge that announced tlr_next=%0b", tlr, $past(tlr_next));

  // The specification's next-state table, typed in row by row rather than
  // taken from the design's case.
  function automatic logic [3:0] table_next(input logic [3:0] from, input logic tms_value);
    case (from)
      TAP_RESET:      return tms_value ? TAP_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:   return tms_value ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:  return tms_value ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return tms_value ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return tms_value ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return tms_value ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return tms_value ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return tms_value ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:  return tms_value ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return tms_value ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return tms_value ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return tms_value ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return tms_value ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        return tms_value ? TAP_SELECT_DR : TAP_RUN_IDLE;  // Update-IR
    endcase
  endfunction

  wire [3:0] state_by_table = table_next(state_before_last_rise, tms_history[0]);

  // Every rising edge with trst_n high follows the table, from any state.
  a_next_state_table :
  assert property (@(posedge tck) disable iff (!trst_n)
      (rise_count >= 2) && !trst_since_rise |-> state == state_by_table)
  else
    $error(
        "tap_ctrl: state %h after %h with tms=%0b, table says %h",
        state,
        state_before_last_rise,
        tms_history[0],
        state_by_table
    );

endmodule

bind vox_scan_tap_ctrl vox_scan_tap_ctrl_chk u_tap_ctrl_chk (.*);
