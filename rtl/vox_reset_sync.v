// Reset synchronizer: rst_out asserts as soon as rst_in does and releases
// after STAGES rising edges of clk, so the release is synchronous to clk.

module vox_reset_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  // A single flop would release straight from its own possibly metastable
  // output.
  generate
    if (STAGES < 2) begin : g_bad_stages
      vox_param_error_reset_sync_stages_must_be_at_least_2 u_param_error ();
    end
  endgenerate

  // The last stage drives asynchronous resets downstream and is also the
  // chain's data: that is what a reset synchronizer is.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] rst_chain_reg;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or posedge rst_in) begin
    if (rst_in) begin
      rst_chain_reg <= {STAGES{1'b1}};
    end else begin
      rst_chain_reg <= {rst_chain_reg[STAGES-2:0], 1'b0};
    end
  end

  assign rst_out = rst_chain_reg[STAGES-1];

endmodule
