// Bound checker for the vox_lbist top: pass only with done and equal to
// done with the cause NONE (records, READs and pass agree), the external
// TDO enable low while the TAP is not the external tester's, the m_evt
// stream rule, and TCK never stopped for longer than 3H cycles while the
// sequencer runs the pattern scans under EXTEST.

module vox_lbist_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        lbist_busy,
    input logic        lbist_done,
    input logic        lbist_pass,
    input logic [ 3:0] cause,
    input logic        not_ext,
    input logic        ext_tdo_oe,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data,
    input logic        eng_tck,
    input logic        in_patterns,
    input logic [15:0] half
);

  bit seen_reset = 1'b0;
  int tck_low_cycles = 0;
  // The engine's effective half-period; constant during a run.
  logic [15:0] half_eff;

  assign half_eff = (half < 16'd4) ? 16'd4 : half;

  always @(posedge clk_sys) begin
    if (rst_sys) seen_reset <= 1'b1;
    if (rst_sys || eng_tck || !in_patterns) tck_low_cycles <= 0;
    else tck_low_cycles <= tck_low_cycles + 1;
  end

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      lbist_pass |-> lbist_done)
  else $error("lbist: pass without done");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      lbist_pass == (lbist_done && cause == 4'd0))
  else $error("lbist: pass %b, done %b, cause %0d disagree", lbist_pass, lbist_done, cause);

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset) not_ext |-> !ext_tdo_oe)
  else $error("lbist: ext_tdo_oe high while the TAP is not the external tester's");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ))
  else $error("lbist: m_evt record withdrawn or changed before it was taken");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      tck_low_cycles <= 3 * int'(half_eff))
  else $error("lbist: TCK low for %0d cycles during the pattern scans", tck_low_cycles);

endmodule

bind vox_lbist vox_lbist_chk u_lbist_chk (
    .*,
    .in_patterns(u_seq.in_patterns)
);
