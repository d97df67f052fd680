// Pad multiplexer: core, EXTEST update latches or the guard's safe set.
// Combinational and stateless; its selects are flop outputs of both domains.

module vox_scan_pad_mux #(
    parameter integer N_BIDIR = 16,
    parameter integer N_IN = 4
) (
    input  wire                    instr_extest,
    input  wire                    tap_tlr,
    input  wire                    guard_override,
    input  wire [     N_BIDIR-1:0] core_o,
    input  wire [     N_BIDIR-1:0] core_oe,
    input  wire [     N_BIDIR-1:0] upd_o,
    input  wire [     N_BIDIR-1:0] upd_oe,
    input  wire [     N_BIDIR-1:0] safe_o,
    input  wire [     N_BIDIR-1:0] safe_oe,
    input  wire [N_BIDIR+N_IN-1:0] pad_i,
    output wire [     N_BIDIR-1:0] pad_o,
    output wire [     N_BIDIR-1:0] pad_oe,
    output wire [N_BIDIR+N_IN-1:0] core_i
);

  // tap_tlr rises on the tck rising edge into Test-Logic-Reset and
  // instr_extest falls on the next falling edge, so the AND cannot glitch and
  // the pins return to the core as soon as the TAP enters reset.
  wire test_owned = instr_extest & ~tap_tlr;

  assign pad_o  = guard_override ? safe_o : (test_owned ? upd_o : core_o);
  assign pad_oe = guard_override ? safe_oe : (test_owned ? upd_oe : core_oe);
  assign core_i = pad_i;

endmodule
