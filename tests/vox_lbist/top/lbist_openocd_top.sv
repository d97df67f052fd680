// Top of the vox_lbist OpenOCD harness: vox_lbist (AUTO_START, every pin in
// the drive mask) drives a vox_scan whose pads are looped back; the C++
// server drives clk_sys, rst_sys and the external TAP pins, nothing inside.

module lbist_openocd_top #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4,
    // Level of the input-only pins and of an undriven bidirectional pin.
    parameter logic [N_IN-1:0] IN_LEVELS = 4'b1010,
    parameter logic [N_BIDIR-1:0] PULL_LEVELS = 16'h5A3C,
    // The IDCODE vox_lbist expects; another value makes the self-test fail
    // (a manual check that the harness stops before serving).
    parameter logic [31:0] LB_IDCODE = 32'h1B5C_A0C3
) (
    input  logic        clk_sys,
    input  logic        rst_sys,
    input  logic        ext_tck,
    input  logic        ext_tms,
    input  logic        ext_tdi,
    input  logic        ext_trst_n,
    output logic        ext_tdo,
    output logic        ext_tdo_oe,
    // Power-up only (see below): force the target's trst_n high or low, and
    // pass the external TCK straight to the target while rst_sys is held.
    input  logic        por_trst_high,
    input  logic        por_trst_low,
    input  logic        por_tck_direct,
    // Assertions are off until this first rises (see below).
    input  logic        checks_on,
    // Config words (READs of the results) and records.
    input  logic        s_cfg_valid,
    output logic        s_cfg_ready,
    input  logic [31:0] s_cfg_data,
    output logic        m_evt_valid,
    output logic [31:0] m_evt_data,
    output logic        lbist_busy,
    output logic        lbist_done,
    output logic        lbist_pass,
    output logic        guard_tripped
);

  logic tgt_tck, tgt_tms, tgt_tdi, tgt_trst_n;
  logic scan_tdo, scan_tdo_oe;
  logic scan_cfg_ready, scan_evt_valid;
  logic [31:0] scan_evt_data;
  logic [N_BIDIR+N_IN-1:0] core_i;
  logic [N_BIDIR-1:0] pad_o, pad_oe;
  logic [N_BIDIR+N_IN-1:0] pad_i;

  vox_lbist #(
      .N_BIDIR         (N_BIDIR),
      .N_IN            (N_IN),
      .IDCODE          (LB_IDCODE),
      .RESET_DRIVE_MASK({N_BIDIR{1'b1}}),
      .AUTO_START      (1)
  ) u_lbist (
      .clk_sys          (clk_sys),
      .rst_sys          (rst_sys),
      .ext_tck          (ext_tck),
      .ext_tms          (ext_tms),
      .ext_tdi          (ext_tdi),
      .ext_trst_n       (ext_trst_n),
      .ext_tdo          (ext_tdo),
      .ext_tdo_oe       (ext_tdo_oe),
      .tgt_tck          (tgt_tck),
      .tgt_tms          (tgt_tms),
      .tgt_tdi          (tgt_tdi),
      .tgt_trst_n       (tgt_trst_n),
      .tgt_tdo          (scan_tdo),
      .tgt_tdo_oe       (scan_tdo_oe),
      .tgt_guard_tripped(guard_tripped),
      .s_cfg_valid      (s_cfg_valid),
      .s_cfg_ready      (s_cfg_ready),
      .s_cfg_data       (s_cfg_data),
      .m_evt_valid      (m_evt_valid),
      .m_evt_ready      (1'b1),
      .m_evt_data       (m_evt_data),
      .lbist_busy       (lbist_busy),
      .lbist_done       (lbist_done),
      .lbist_pass       (lbist_pass)
  );

  // A two-state simulation needs the target's first trst_n assertion to be an
  // edge and TCK edges under rst_sys (its record FIFO write side is reset
  // through a TCK-domain synchronizer); vox_lbist's clock switch passes no
  // TCK during rst_sys. tests/vox_lbist/top/tb_lbist_top.sv does the same.
  wire scan_trst_n = por_trst_high | (~por_trst_low & tgt_trst_n);
  wire scan_tck = por_tck_direct ? ext_tck : tgt_tck;
  // The first evaluation can count trst_n's time-0 value as a rising edge
  // with the target's flops still random: assertions are off for that instant
  // only (Verilator's $assertoff acts on all of them), as in tb_lbist_top.
  initial $assertoff;
  always @(posedge checks_on) $asserton;

  vox_scan #(
      .N_BIDIR(N_BIDIR),
      .N_IN   (N_IN)
  ) u_scan (
      .tck          (scan_tck),
      .trst_n       (scan_trst_n),
      .tms          (tgt_tms),
      .tdi          (tgt_tdi),
      .tdo          (scan_tdo),
      .tdo_oe       (scan_tdo_oe),
      .clk_sys      (clk_sys),
      .rst_sys      (rst_sys),
      .core_o       ({N_BIDIR{1'b0}}),
      .core_oe      ({N_BIDIR{1'b0}}),
      .core_i       (core_i),
      .pad_o        (pad_o),
      .pad_oe       (pad_oe),
      .pad_i        (pad_i),
      .s_cfg_valid  (1'b0),
      .s_cfg_ready  (scan_cfg_ready),
      .s_cfg_data   (32'h0),
      .m_evt_valid  (scan_evt_valid),
      .m_evt_ready  (1'b1),
      .m_evt_data   (scan_evt_data),
      .guard_tripped(guard_tripped)
  );

  // Fault-free pads: a driven pin reads back its own driver, an undriven one
  // its pull level.
  always_comb pad_i = {IN_LEVELS, (pad_o & pad_oe) | (PULL_LEVELS & ~pad_oe)};

endmodule
