// Bound checker for vox_scan_pad_mux: the truth table of the specification,
// checked whenever an input changes (the mux is combinational).

module vox_scan_pad_mux_chk #(
    parameter int N_BIDIR = 16,
    parameter int N_IN = 4
) (
    input logic                    instr_extest,
    input logic                    tap_tlr,
    input logic                    guard_override,
    input logic [     N_BIDIR-1:0] core_o,
    input logic [     N_BIDIR-1:0] core_oe,
    input logic [     N_BIDIR-1:0] upd_o,
    input logic [     N_BIDIR-1:0] upd_oe,
    input logic [     N_BIDIR-1:0] safe_o,
    input logic [     N_BIDIR-1:0] safe_oe,
    input logic [N_BIDIR+N_IN-1:0] pad_i,
    input logic [     N_BIDIR-1:0] pad_o,
    input logic [     N_BIDIR-1:0] pad_oe,
    input logic [N_BIDIR+N_IN-1:0] core_i
);

  // Override first, then EXTEST outside Test-Logic-Reset, else the core.
  logic [N_BIDIR-1:0] expected_o;
  logic [N_BIDIR-1:0] expected_oe;

  always_comb begin
    if (guard_override) begin
      expected_o  = safe_o;
      expected_oe = safe_oe;
    end else if (instr_extest && !tap_tlr) begin
      expected_o  = upd_o;
      expected_oe = upd_oe;
    end else begin
      expected_o  = core_o;
      expected_oe = core_oe;
    end
  end

  always_comb begin
    a_pad_o_truth_table :
    assert (pad_o === expected_o)
    else $error("pad_mux: pad_o %h, expected %h", pad_o, expected_o);
    a_pad_oe_truth_table :
    assert (pad_oe === expected_oe)
    else $error("pad_mux: pad_oe %h, expected %h", pad_oe, expected_oe);
    a_core_i_is_pad_i :
    assert (core_i === pad_i)
    else $error("pad_mux: core_i %h differs from pad_i %h", core_i, pad_i);
  end

endmodule

bind vox_scan_pad_mux vox_scan_pad_mux_chk #(
    .N_BIDIR(N_BIDIR),
    .N_IN(N_IN)
) u_vox_scan_pad_mux_chk (.*);
