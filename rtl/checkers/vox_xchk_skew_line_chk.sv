// Bound checker for vox_xchk_skew_line: the line delays A by exactly SKEW
// edges, and its valid flag is high exactly when the delayed sample was taken
// at an edge that did not sample rst_sys.

module vox_xchk_skew_line_chk #(
    parameter int N_PINS = 16,
    parameter int SKEW   = 0
) (
    input logic              clk_sys,
    input logic              rst_sys,
    input logic [N_PINS-1:0] a_o,
    input logic [N_PINS-1:0] a_oe,
    input logic [N_PINS-1:0] a_dly_o,
    input logic [N_PINS-1:0] a_dly_oe,
    input logic              a_valid
);

  // Checker-only state, never synthesized: edges without rst_sys since the
  // last one with it (saturating at SKEW), counted once a reset was seen.
  int clean_edges = 0;
  bit reset_seen = 1'b0;
  int edge_count = 0;

  always @(posedge clk_sys) begin
    if (edge_count <= SKEW) edge_count <= edge_count + 1;
    if (rst_sys) begin
      reset_seen  <= 1'b1;
      clean_edges <= 0;
    end else if (clean_edges < SKEW) begin
      clean_edges <= clean_edges + 1;
    end
  end

  a_valid_after_skew_clean_edges :
  assert property (@(posedge clk_sys) reset_seen |-> a_valid == (clean_edges >= SKEW))
  else
    $error("skew_line: a_valid=%0b after %0d clean edges (SKEW %0d)", a_valid, clean_edges, SKEW);

  generate
    if (SKEW == 0) begin : g_direct
      a_direct :
      assert property (@(posedge clk_sys) a_dly_o == a_o && a_dly_oe == a_oe && a_valid)
      else $error("skew_line: SKEW 0 but the delayed A differs from A");
    end else begin : g_delayed
      a_delay_is_skew :
      assert property (@(posedge clk_sys) edge_count > SKEW |-> a_dly_o == $past(
          a_o, SKEW
      ) && a_dly_oe == $past(
          a_oe, SKEW
      ))
      else $error("skew_line: delayed A is not A of %0d edges before", SKEW);
    end
  endgenerate

endmodule

bind vox_xchk_skew_line vox_xchk_skew_line_chk #(
    .N_PINS(N_PINS),
    .SKEW  (SKEW)
) u_skew_line_chk (.*);
