// Skew delay line: delays channel A by SKEW clk_sys cycles so that it lines
// up with channel B, and says when the delayed value was sampled outside
// rst_sys. The data flops are not reset; the valid line covers them.

module vox_xchk_skew_line #(
    parameter integer N_PINS = 16,
    parameter integer SKEW   = 0
) (
    input  wire              clk_sys,
    input  wire              rst_sys,
    input  wire [N_PINS-1:0] a_o,
    input  wire [N_PINS-1:0] a_oe,
    output wire [N_PINS-1:0] a_dly_o,
    output wire [N_PINS-1:0] a_dly_oe,
    output wire              a_valid
);

  `include "vox_xchk_defs.vh"

  // The tap vectors rely on this range; the top level checks it too, this
  // keeps the unit safe when instanced alone.
  generate
    if (SKEW < 0 || SKEW > XCHK_MAX_SKEW) begin : g_bad_skew
      vox_xchk_param_error_skew_must_be_0_to_7 u_param_error ();
    end
  endgenerate

  // Stage s feeds stage s + 1; tap 0 is the port, tap SKEW the output.
  wire [N_PINS*(SKEW+1)-1:0] tap_o;
  wire [N_PINS*(SKEW+1)-1:0] tap_oe;
  wire [             SKEW:0] tap_valid;

  assign tap_o[N_PINS-1:0]  = a_o;
  assign tap_oe[N_PINS-1:0] = a_oe;
  assign tap_valid[0]       = 1'b1;

  genvar stage;
  generate
    for (stage = 0; stage < SKEW; stage = stage + 1) begin : g_stage
      reg [N_PINS-1:0] line_o_reg;
      reg [N_PINS-1:0] line_oe_reg;
      reg              line_valid_reg;

      always @(posedge clk_sys) begin
        line_o_reg  <= tap_o[stage*N_PINS+:N_PINS];
        line_oe_reg <= tap_oe[stage*N_PINS+:N_PINS];
      end

      // A sample taken at an edge that sees rst_sys is not a channel value
      // to compare against.
      always @(posedge clk_sys) begin
        if (rst_sys) begin
          line_valid_reg <= 1'b0;
        end else begin
          line_valid_reg <= tap_valid[stage];
        end
      end

      assign tap_o[(stage+1)*N_PINS+:N_PINS]  = line_o_reg;
      assign tap_oe[(stage+1)*N_PINS+:N_PINS] = line_oe_reg;
      assign tap_valid[stage+1]               = line_valid_reg;
    end

    if (SKEW == 0) begin : g_no_line
      // Without a line the clock and reset have nothing to drive.
      wire unused_clock_reset = &{1'b0, clk_sys, rst_sys};
    end
  endgenerate

  assign a_dly_o  = tap_o[SKEW*N_PINS+:N_PINS];
  assign a_dly_oe = tap_oe[SKEW*N_PINS+:N_PINS];
  assign a_valid  = tap_valid[SKEW];

endmodule
