// Bound checker for the vox_scan top level: pad ownership and override at the
// pins, tdo_oe, valid/ready rules on s_cfg and m_evt, reset values, and the
// minimum rst_sys pulse.

module vox_scan_chk #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4
) (
    input logic                    tck,
    input logic                    trst_n,
    input logic                    tdo_oe,
    input logic                    clk_sys,
    input logic                    rst_sys,
    input logic [     N_BIDIR-1:0] core_o,
    input logic [     N_BIDIR-1:0] core_oe,
    input logic [N_BIDIR+N_IN-1:0] core_i,
    input logic [     N_BIDIR-1:0] pad_o,
    input logic [     N_BIDIR-1:0] pad_oe,
    input logic [N_BIDIR+N_IN-1:0] pad_i,
    input logic                    s_cfg_valid,
    input logic                    s_cfg_ready,
    input logic [            31:0] s_cfg_data,
    input logic                    m_evt_valid,
    input logic                    m_evt_ready,
    input logic [            31:0] m_evt_data,
    input logic                    guard_tripped,
    // Internal nets of the top level.
    input logic                    instr_extest,
    input logic                    tap_tlr,
    input logic                    shift_ir,
    input logic                    shift_dr,
    input logic [     N_BIDIR-1:0] upd_o,
    input logic [     N_BIDIR-1:0] upd_oe,
    input logic                    guard_override,
    input logic [     N_BIDIR-1:0] safe_o,
    input logic [     N_BIDIR-1:0] safe_oe
);

  localparam int RST_SYS_MIN_CYCLES = 4;

  // Consecutive clk_sys edges that sampled rst_sys high, saturating. Checker
  // bookkeeping starts from 0: the first reset pulse is measured whole.
  int unsigned rst_sys_run = 0;
  // rst_sys at the previous clk_sys edge; the synchronous reset values are
  // due from the edge after the first one that samples rst_sys.
  logic rst_sys_prev = 1'b0;
  // TAP flops start from random values until they have reacted to trst_n
  // (its falling edge, or a tck edge with trst_n low).
  logic trst_seen = 1'b0;

  wire test_owned = instr_extest && !tap_tlr;
  wire pads_core = (pad_o == core_o) && (pad_oe == core_oe);
  wire pads_update = (pad_o == upd_o) && (pad_oe == upd_oe);
  wire pads_safe = (pad_o == safe_o) && (pad_oe == safe_oe);

  always @(posedge tck or negedge trst_n) if (!trst_n) trst_seen <= 1'b1;

  always @(posedge clk_sys) begin
    rst_sys_prev <= rst_sys;
    if (!rst_sys) rst_sys_run <= 0;
    else if (rst_sys_run < RST_SYS_MIN_CYCLES) rst_sys_run <= rst_sys_run + 1;
  end

  // The pad mux is combinational with selects from both domains, so the pins
  // are checked at the edges of both clocks, including tck falling, where
  // instr_extest changes.
  a_pads_core_sys :
  assert property (@(posedge clk_sys) !test_owned && !guard_override |-> pads_core)
  else $error("vox_scan: pads differ from core while not test-owned (clk_sys)");

  a_pads_core_tck_rise :
  assert property (@(posedge tck) !test_owned && !guard_override |-> pads_core)
  else $error("vox_scan: pads differ from core while not test-owned (tck rise)");

  a_pads_core_tck_fall :
  assert property (@(negedge tck) !test_owned && !guard_override |-> pads_core)
  else $error("vox_scan: pads differ from core while not test-owned (tck fall)");

  a_pads_update_sys :
  assert property (@(posedge clk_sys) test_owned && !guard_override |-> pads_update)
  else $error("vox_scan: test-owned pads differ from the BSR update latches (clk_sys)");

  a_pads_update_tck_fall :
  assert property (@(negedge tck) test_owned && !guard_override |-> pads_update)
  else $error("vox_scan: test-owned pads differ from the BSR update latches (tck fall)");

  a_pads_safe_sys :
  assert property (@(posedge clk_sys) guard_override |-> pads_safe)
  else
    $error(
        "vox_scan: override active but pad_o=%h pad_oe=%h, safe set %h/%h",
        pad_o,
        pad_oe,
        safe_o,
        safe_oe
    );

  a_pads_safe_tck :
  assert property (@(negedge tck) guard_override |-> pads_safe)
  else $error("vox_scan: override active but pads not in the safe set (tck fall)");

  a_core_i_is_pad_i :
  assert property (@(posedge clk_sys) core_i == pad_i)
  else $error("vox_scan: core_i %h differs from pad_i %h", core_i, pad_i);

  a_tdo_oe_off_in_override_sys :
  assert property (@(posedge clk_sys) guard_override |-> !tdo_oe)
  else $error("vox_scan: tdo_oe high while the guard override is active (clk_sys)");

  a_tdo_oe_off_in_override_tck :
  assert property (@(posedge tck) guard_override |-> !tdo_oe)
  else $error("vox_scan: tdo_oe high while the guard override is active (tck rise)");

  // tdo_oe is retimed on the falling edge from the state, which changes on the
  // rising edge: sampled at a rising edge it belongs to the state just left.
  a_tdo_oe_only_in_shift :
  assert property (@(posedge tck) disable iff (!trst_n || !trst_seen) tdo_oe |-> shift_ir || shift_dr)
  else $error("vox_scan: tdo_oe high outside Shift-IR and Shift-DR");

  a_tdo_oe_low_in_trst :
  assert property (@(posedge clk_sys) !trst_n |-> !tdo_oe)
  else $error("vox_scan: tdo_oe high while trst_n is low");

  // Config word stream: the source holds a word until it is taken.
  a_s_cfg_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_valid && !s_cfg_ready |=> s_cfg_valid && $stable(
      s_cfg_data
  ))
  else $error("vox_scan: s_cfg word withdrawn or changed before it was taken");

  // Event record stream: the block holds a record until it is taken.
  a_m_evt_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ))
  else $error("vox_scan: m_evt record withdrawn or changed before it was taken");

  a_reset_values :
  assert property (@(posedge clk_sys) rst_sys && rst_sys_prev |->
      !s_cfg_ready && !m_evt_valid && !guard_tripped)
  else
    $error(
        "vox_scan: during rst_sys s_cfg_ready=%0b m_evt_valid=%0b guard_tripped=%0b",
        s_cfg_ready,
        m_evt_valid,
        guard_tripped
    );

  a_rst_sys_min_pulse :
  assert property (@(posedge clk_sys) rst_sys_prev && !rst_sys |-> rst_sys_run >= RST_SYS_MIN_CYCLES)
  else
    $error(
        "vox_scan: rst_sys held %0d clk_sys cycles, at least %0d required",
        rst_sys_run,
        RST_SYS_MIN_CYCLES
    );

endmodule

bind vox_scan vox_scan_chk #(
    .N_BIDIR(N_BIDIR),
    .N_IN(N_IN)
) u_vox_scan_chk (.*);
