// Proof harness for vox_scan_pad_mux: the specification's truth table
// (override, test-owned, core) for every pin and every input value.

module vox_scan_pad_mux_props #(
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

  // Test-owned: EXTEST loaded and the TAP not in Test-Logic-Reset.
  wire test_owned = instr_extest && !tap_tlr;

  for (genvar pin = 0; pin < N_BIDIR; pin++) begin : g_pin
    logic expected_o;
    logic expected_oe;

    // One row per line of the table: override, then test-owned, then core.
    always_comb begin
      case ({
        guard_override, test_owned
      })
        2'b00: begin
          expected_o  = core_o[pin];
          expected_oe = core_oe[pin];
        end
        2'b01: begin
          expected_o  = upd_o[pin];
          expected_oe = upd_oe[pin];
        end
        default: begin
          expected_o  = safe_o[pin];
          expected_oe = safe_oe[pin];
        end
      endcase
      a_pad_o_table : assert (pad_o[pin] == expected_o);
      a_pad_oe_table : assert (pad_oe[pin] == expected_oe);
    end
  end

  always_comb begin
    a_core_i_is_pad_i : assert (core_i == pad_i);
  end

endmodule

bind vox_scan_pad_mux vox_scan_pad_mux_props #(
    .N_BIDIR(N_BIDIR),
    .N_IN   (N_IN)
) u_props (.*);
