// Bound checker for vox_lbist_rec: the record stream rule, no record
// overwritten, lost always 0, only this unit's record types.

module vox_lbist_rec_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        run_start,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [31:0] m_rec_data
);

  bit seen_reset = 1'b0;

  always @(posedge clk_sys) begin
    if (rst_sys) seen_reset <= 1'b1;
  end

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("rec: record withdrawn or changed before it was taken");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      run_start |-> !m_rec_valid || m_rec_ready)
  else $error("rec: START record would overwrite a waiting record");

  assert property (@(posedge clk_sys) disable iff (rst_sys || !seen_reset)
      m_rec_valid |-> !m_rec_data[27] &&
      (m_rec_data[31:28] == 4'h1 || m_rec_data[31:28] == 4'h2 || m_rec_data[31:28] == 4'h4))
  else $error("rec: malformed record %h", m_rec_data);

endmodule

bind vox_lbist_rec vox_lbist_rec_chk u_rec_chk (.*);
