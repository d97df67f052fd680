// Test-plan cover points of vox_scan (doc/spec.rst, Test plan and coverage),
// one cover module per unit bound like the checkers; simulation only. Counts
// are read from the coverage database of the coverage build.

// The test plan's points of every unit stay in this one file, so its module
// names cannot all match the file name.
/* verilator lint_off DECLFILENAME */

// Top level: every record type at m_evt with lost = 0, with lost = 1 where
// its source can drop (TCK and guard records; config records are never
// dropped), and every cause of TAP_RESET and TRIP.
module vox_scan_cover (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data
);

  `include "vox_scan_defs.vh"

  wire evt_taken = !rst_sys && m_evt_valid && m_evt_ready;
  wire [3:0] evt_type = m_evt_data[EVT_TYPE_MSB:EVT_TYPE_LSB];
  wire evt_lost = m_evt_data[EVT_LOST_BIT];
  wire [19:0] evt_value = m_evt_data[EVT_VALUE_MSB:EVT_VALUE_LSB];

  property p_record(logic [3:0] record_type, logic lost_value);
    @(posedge clk_sys) evt_taken && evt_type == record_type && evt_lost == lost_value;
  endproperty

  property p_cause(logic [3:0] record_type, logic [19:0] cause);
    @(posedge clk_sys) evt_taken && evt_type == record_type && evt_value == cause;
  endproperty

  c_evt_update_ir_lost0 :
  cover property (p_record(EVT_UPDATE_IR, 1'b0));
  c_evt_update_ir_lost1 :
  cover property (p_record(EVT_UPDATE_IR, 1'b1));
  c_evt_tap_reset_lost0 :
  cover property (p_record(EVT_TAP_RESET, 1'b0));
  c_evt_tap_reset_lost1 :
  cover property (p_record(EVT_TAP_RESET, 1'b1));
  c_evt_trip_lost0 :
  cover property (p_record(EVT_TRIP, 1'b0));
  c_evt_trip_lost1 :
  cover property (p_record(EVT_TRIP, 1'b1));
  c_evt_release_lost0 :
  cover property (p_record(EVT_RELEASE, 1'b0));
  c_evt_release_lost1 :
  cover property (p_record(EVT_RELEASE, 1'b1));
  c_evt_commit_lost0 :
  cover property (p_record(EVT_COMMIT, 1'b0));
  c_evt_cfg_error_lost0 :
  cover property (p_record(EVT_CFG_ERROR, 1'b0));
  c_evt_readback_lost0 :
  cover property (p_record(EVT_READBACK, 1'b0));

  c_evt_tap_reset_by_tms :
  cover property (p_cause(EVT_TAP_RESET, RESET_CAUSE_TMS));
  c_evt_tap_reset_by_trst :
  cover property (p_cause(EVT_TAP_RESET, RESET_CAUSE_TRST));
  c_evt_trip_by_stall :
  cover property (p_cause(EVT_TRIP, TRIP_CAUSE_STALL));
  c_evt_trip_by_system_reset :
  cover property (p_cause(EVT_TRIP, TRIP_CAUSE_SYSTEM_RESET));

endmodule

// TAP controller: every state and every one of the 32 arcs of the
// next-state table, each arc seen as the state after the edge.
module vox_scan_tap_ctrl_cover (
    input logic       tck,
    input logic       trst_n,
    input logic       tms,
    input logic [3:0] state
);

  `include "vox_scan_defs.vh"

  // Set by trst_n and cleared by each tck rising edge with trst_n high: an
  // arc counts only if no trst_n pulse came between its two edges.
  logic trst_since_edge = 1'b0;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) trst_since_edge <= 1'b1;
    else trst_since_edge <= 1'b0;
  end

  property p_state(logic [3:0] tap_state);
    @(posedge tck) trst_n && state == tap_state;
  endproperty

  property p_arc(logic [3:0] from_state, logic tms_value, logic [3:0] to_state);
    @(posedge tck) trst_n && state == from_state && tms == tms_value ##1
        !trst_since_edge && state == to_state;
  endproperty

  c_state_test_logic_reset :
  cover property (p_state(TAP_RESET));
  c_state_run_test_idle :
  cover property (p_state(TAP_RUN_IDLE));
  c_state_select_dr :
  cover property (p_state(TAP_SELECT_DR));
  c_state_capture_dr :
  cover property (p_state(TAP_CAPTURE_DR));
  c_state_shift_dr :
  cover property (p_state(TAP_SHIFT_DR));
  c_state_exit1_dr :
  cover property (p_state(TAP_EXIT1_DR));
  c_state_pause_dr :
  cover property (p_state(TAP_PAUSE_DR));
  c_state_exit2_dr :
  cover property (p_state(TAP_EXIT2_DR));
  c_state_update_dr :
  cover property (p_state(TAP_UPDATE_DR));
  c_state_select_ir :
  cover property (p_state(TAP_SELECT_IR));
  c_state_capture_ir :
  cover property (p_state(TAP_CAPTURE_IR));
  c_state_shift_ir :
  cover property (p_state(TAP_SHIFT_IR));
  c_state_exit1_ir :
  cover property (p_state(TAP_EXIT1_IR));
  c_state_pause_ir :
  cover property (p_state(TAP_PAUSE_IR));
  c_state_exit2_ir :
  cover property (p_state(TAP_EXIT2_IR));
  c_state_update_ir :
  cover property (p_state(TAP_UPDATE_IR));

  // The next-state table of the specification, tms = 0 then tms = 1.
  c_arc_test_logic_reset_0 :
  cover property (p_arc(TAP_RESET, 1'b0, TAP_RUN_IDLE));
  c_arc_test_logic_reset_1 :
  cover property (p_arc(TAP_RESET, 1'b1, TAP_RESET));
  c_arc_run_test_idle_0 :
  cover property (p_arc(TAP_RUN_IDLE, 1'b0, TAP_RUN_IDLE));
  c_arc_run_test_idle_1 :
  cover property (p_arc(TAP_RUN_IDLE, 1'b1, TAP_SELECT_DR));
  c_arc_select_dr_0 :
  cover property (p_arc(TAP_SELECT_DR, 1'b0, TAP_CAPTURE_DR));
  c_arc_select_dr_1 :
  cover property (p_arc(TAP_SELECT_DR, 1'b1, TAP_SELECT_IR));
  c_arc_capture_dr_0 :
  cover property (p_arc(TAP_CAPTURE_DR, 1'b0, TAP_SHIFT_DR));
  c_arc_capture_dr_1 :
  cover property (p_arc(TAP_CAPTURE_DR, 1'b1, TAP_EXIT1_DR));
  c_arc_shift_dr_0 :
  cover property (p_arc(TAP_SHIFT_DR, 1'b0, TAP_SHIFT_DR));
  c_arc_shift_dr_1 :
  cover property (p_arc(TAP_SHIFT_DR, 1'b1, TAP_EXIT1_DR));
  c_arc_exit1_dr_0 :
  cover property (p_arc(TAP_EXIT1_DR, 1'b0, TAP_PAUSE_DR));
  c_arc_exit1_dr_1 :
  cover property (p_arc(TAP_EXIT1_DR, 1'b1, TAP_UPDATE_DR));
  c_arc_pause_dr_0 :
  cover property (p_arc(TAP_PAUSE_DR, 1'b0, TAP_PAUSE_DR));
  c_arc_pause_dr_1 :
  cover property (p_arc(TAP_PAUSE_DR, 1'b1, TAP_EXIT2_DR));
  c_arc_exit2_dr_0 :
  cover property (p_arc(TAP_EXIT2_DR, 1'b0, TAP_SHIFT_DR));
  c_arc_exit2_dr_1 :
  cover property (p_arc(TAP_EXIT2_DR, 1'b1, TAP_UPDATE_DR));
  c_arc_update_dr_0 :
  cover property (p_arc(TAP_UPDATE_DR, 1'b0, TAP_RUN_IDLE));
  c_arc_update_dr_1 :
  cover property (p_arc(TAP_UPDATE_DR, 1'b1, TAP_SELECT_DR));
  c_arc_select_ir_0 :
  cover property (p_arc(TAP_SELECT_IR, 1'b0, TAP_CAPTURE_IR));
  c_arc_select_ir_1 :
  cover property (p_arc(TAP_SELECT_IR, 1'b1, TAP_RESET));
  c_arc_capture_ir_0 :
  cover property (p_arc(TAP_CAPTURE_IR, 1'b0, TAP_SHIFT_IR));
  c_arc_capture_ir_1 :
  cover property (p_arc(TAP_CAPTURE_IR, 1'b1, TAP_EXIT1_IR));
  c_arc_shift_ir_0 :
  cover property (p_arc(TAP_SHIFT_IR, 1'b0, TAP_SHIFT_IR));
  c_arc_shift_ir_1 :
  cover property (p_arc(TAP_SHIFT_IR, 1'b1, TAP_EXIT1_IR));
  c_arc_exit1_ir_0 :
  cover property (p_arc(TAP_EXIT1_IR, 1'b0, TAP_PAUSE_IR));
  c_arc_exit1_ir_1 :
  cover property (p_arc(TAP_EXIT1_IR, 1'b1, TAP_UPDATE_IR));
  c_arc_pause_ir_0 :
  cover property (p_arc(TAP_PAUSE_IR, 1'b0, TAP_PAUSE_IR));
  c_arc_pause_ir_1 :
  cover property (p_arc(TAP_PAUSE_IR, 1'b1, TAP_EXIT2_IR));
  c_arc_exit2_ir_0 :
  cover property (p_arc(TAP_EXIT2_IR, 1'b0, TAP_SHIFT_IR));
  c_arc_exit2_ir_1 :
  cover property (p_arc(TAP_EXIT2_IR, 1'b1, TAP_UPDATE_IR));
  c_arc_update_ir_0 :
  cover property (p_arc(TAP_UPDATE_IR, 1'b0, TAP_RUN_IDLE));
  c_arc_update_ir_1 :
  cover property (p_arc(TAP_UPDATE_IR, 1'b1, TAP_SELECT_DR));

endmodule

// Stall guard: every transition of the guard FSM, the two decisions that
// share a cycle with expiry or with reset release, and rst_sys in each state.
module vox_scan_stall_guard_cover (
    input logic       clk_sys,
    input logic       rst_sys,
    input logic [1:0] guard_state,
    input logic       guard_owned,
    input logic       expired_reg
);

  `include "vox_scan_defs.vh"

  property p_guard_arc(logic [1:0] from_state, logic [1:0] to_state);
    @(posedge clk_sys) !rst_sys && guard_state == from_state ##1 guard_state == to_state;
  endproperty

  property p_guard_reset(logic [1:0] from_state);
    @(posedge clk_sys) rst_sys && guard_state == from_state ##1 guard_state == GUARD_INIT;
  endproperty

  c_guard_init_to_idle :
  cover property (p_guard_arc(GUARD_INIT, GUARD_IDLE));
  // Reset release with the pins owned: TRIP with cause "system reset".
  c_guard_init_to_tripped :
  cover property (p_guard_arc(GUARD_INIT, GUARD_TRIPPED));
  c_guard_idle_stays :
  cover property (p_guard_arc(GUARD_IDLE, GUARD_IDLE));
  c_guard_idle_to_armed :
  cover property (p_guard_arc(GUARD_IDLE, GUARD_ARMED));
  c_guard_armed_stays :
  cover property (p_guard_arc(GUARD_ARMED, GUARD_ARMED));
  c_guard_armed_to_idle :
  cover property (p_guard_arc(GUARD_ARMED, GUARD_IDLE));
  c_guard_armed_to_tripped :
  cover property (p_guard_arc(GUARD_ARMED, GUARD_TRIPPED));
  c_guard_tripped_stays :
  cover property (p_guard_arc(GUARD_TRIPPED, GUARD_TRIPPED));
  c_guard_tripped_to_idle :
  cover property (p_guard_arc(GUARD_TRIPPED, GUARD_IDLE));

  // Loss of ownership in the cycle that expiry is flagged: IDLE, no trip.
  c_guard_armed_to_idle_at_expiry :
  cover property (@(posedge clk_sys)
      !rst_sys && guard_state == GUARD_ARMED && expired_reg && !guard_owned ##1
      guard_state == GUARD_IDLE);

  c_guard_reset_in_idle :
  cover property (p_guard_reset(GUARD_IDLE));
  c_guard_reset_in_armed :
  cover property (p_guard_reset(GUARD_ARMED));
  c_guard_reset_in_tripped :
  cover property (p_guard_reset(GUARD_TRIPPED));
  // A trip ended by rst_sys after another instruction was loaded.
  c_guard_reset_in_tripped_not_owned :
  cover property (@(posedge clk_sys)
      rst_sys && guard_state == GUARD_TRIPPED && !guard_owned ##1 guard_state == GUARD_INIT);

endmodule

// Config controller: every CFG_ERROR code, as a record taken by evt_arb.
module vox_scan_cfg_ctrl_cover (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [31:0] m_rec_data
);

  `include "vox_scan_defs.vh"

  wire rec_taken = !rst_sys && m_rec_valid && m_rec_ready;
  wire rec_is_error = m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_CFG_ERROR;
  wire [19:0] rec_value = m_rec_data[EVT_VALUE_MSB:EVT_VALUE_LSB];

  c_cfg_error_bad_index :
  cover property (@(posedge clk_sys) rec_taken && rec_is_error && rec_value == CFG_ERR_BAD_INDEX);
  c_cfg_error_bad_value :
  cover property (@(posedge clk_sys) rec_taken && rec_is_error && rec_value == CFG_ERR_BAD_VALUE);
  c_cfg_error_threshold_low :
  cover property (@(posedge clk_sys)
      rec_taken && rec_is_error && rec_value == CFG_ERR_THRESHOLD_LOW);
  c_cfg_error_locked :
  cover property (@(posedge clk_sys) rec_taken && rec_is_error && rec_value == CFG_ERR_LOCKED);
  c_cfg_error_poisoned :
  cover property (@(posedge clk_sys) rec_taken && rec_is_error && rec_value == CFG_ERR_POISONED);

endmodule

// Event source: a record dropped because the FIFO is full.
module vox_scan_evt_src_cover (
    input logic tck,
    input logic wr_rst,
    input logic wr_full,
    input logic evt_update_ir,
    input logic evt_tlr_entry
);

  c_src_drop_fifo_full :
  cover property (@(posedge tck) !wr_rst && wr_full && (evt_update_ir || evt_tlr_entry));

endmodule

// Event FIFO: full on the TCK side; drained to empty on the clk_sys side.
module vox_scan_evt_fifo_cover (
    input logic tck,
    input logic clk_sys,
    input logic rst_sys,
    input logic wr_rst,
    input logic wr_full,
    input logic m_rd_valid,
    input logic m_rd_ready
);

  c_fifo_full :
  cover property (@(posedge tck) !wr_rst && wr_full);

  c_fifo_empty_after_read :
  cover property (@(posedge clk_sys) !rst_sys && m_rd_valid && m_rd_ready ##1 !m_rd_valid);

endmodule

// Event arbiter: each source granted after it waited behind a record that the
// sink held back (m_evt_ready low while m_evt_valid), and the fixed priority.
// vox_scan's inputs of the common arbiter: 0 guard, 1 event FIFO, 2 config;
// an arbiter of fewer inputs (a unit test of another width) has no points.
module vox_scan_evt_arb_cover #(
    parameter int N_IN = 3
) (
    input logic            clk_sys,
    input logic            rst_sys,
    input logic [N_IN-1:0] s_valid,
    input logic [N_IN-1:0] s_ready,
    input logic            m_valid,
    input logic            m_ready
);

  localparam int IN_GUARD = 0;
  localparam int IN_FIFO = 1;
  localparam int IN_CFG = 2;

  wire sink_stalled = !rst_sys && m_valid && !m_ready;

  if (N_IN > IN_CFG) begin : g_scan_inputs
    c_grant_guard_after_backpressure :
    cover property (@(posedge clk_sys)
        sink_stalled && s_valid[IN_GUARD] ##1 !rst_sys && s_valid[IN_GUARD] && s_ready[IN_GUARD]);
    c_grant_fifo_after_backpressure :
    cover property (@(posedge clk_sys)
        sink_stalled && s_valid[IN_FIFO] ##1 !rst_sys && s_valid[IN_FIFO] && s_ready[IN_FIFO]);
    c_grant_cfg_after_backpressure :
    cover property (@(posedge clk_sys)
        sink_stalled && s_valid[IN_CFG] ##1 !rst_sys && s_valid[IN_CFG] && s_ready[IN_CFG]);

    c_grant_guard_over_fifo :
    cover property (@(posedge clk_sys)
        !rst_sys && s_ready[IN_GUARD] && s_valid[IN_GUARD] && s_valid[IN_FIFO]);
    c_grant_fifo_over_cfg :
    cover property (@(posedge clk_sys)
        !rst_sys && s_ready[IN_FIFO] && s_valid[IN_FIFO] && s_valid[IN_CFG]);
  end

endmodule

bind vox_scan_tap_ctrl vox_scan_tap_ctrl_cover u_tap_ctrl_cover (.*);
bind vox_scan_stall_guard vox_scan_stall_guard_cover u_stall_guard_cover (.*);
bind vox_scan_cfg_ctrl vox_scan_cfg_ctrl_cover u_cfg_ctrl_cover (.*);
bind vox_scan_evt_src vox_scan_evt_src_cover u_evt_src_cover (.*);
bind vox_scan_evt_fifo vox_scan_evt_fifo_cover u_evt_fifo_cover (.*);
bind vox_evt_arb vox_scan_evt_arb_cover #(.N_IN(N_IN)) u_evt_arb_cover (.*);
bind vox_scan vox_scan_cover u_vox_scan_cover (.*);
/* verilator lint_on DECLFILENAME */
