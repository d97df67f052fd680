// Single-bit level synchronizer: STAGES flops in the destination clock.
// The only place a clock-domain crossing flop chain may live. Not reset, so
// it samples continuously through the destination domain's reset.

module vox_sync_bit #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire d,
    output wire q
);

  // A single flop is no synchronizer.
  generate
    if (STAGES < 2) begin : g_bad_stages
      vox_param_error_sync_stages_must_be_at_least_2 u_param_error ();
    end
  endgenerate

  // Tools that recognise synchronizers key on this name.
  reg [STAGES-1:0] sync_chain_reg;

  always @(posedge clk) begin
    sync_chain_reg <= {sync_chain_reg[STAGES-2:0], d};
  end

  assign q = sync_chain_reg[STAGES-1];

endmodule
