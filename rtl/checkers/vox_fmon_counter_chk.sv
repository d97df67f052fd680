// Bound checker for vox_fmon_counter: the count restarts on a boundary pulse
// and never wraps, the snapshot slot holds its word until taken and is never
// overwritten, and the word carries the count of the pulse cycle.

module vox_fmon_counter_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        m_count_valid,
    input logic        m_count_ready,
    input logic [22:0] m_count_data,
    input logic [19:0] latest_count,
    input logic        latest_complete,
    input logic        boundary_pulse,
    input logic [19:0] cycle_count_reg,
    input logic        started_reg,
    input logic        count_complete,
    input logic [ 1:0] index_synced,
    input logic [ 1:0] index_prev_reg,
    input logic        slot_load
);

  localparam logic [19:0] COUNT_MAX = 20'hF_FFFF;

  logic rst_prev = 1'b1;

  always @(posedge clk_sys) rst_prev <= rst_sys;

  a_count_nonzero :
  assert property (@(posedge clk_sys) disable iff (rst_sys || rst_prev) cycle_count_reg != 0)
  else $error("counter: cycle count is 0");

  a_count_restarts :
  assert property (@(posedge clk_sys) disable iff (rst_sys) boundary_pulse |=> cycle_count_reg == 1)
  else $error("counter: count %0d after a boundary pulse", cycle_count_reg);

  a_count_increments_or_saturates :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      !boundary_pulse |=> cycle_count_reg == ($past(
      cycle_count_reg
  ) == COUNT_MAX ? COUNT_MAX : $past(
      cycle_count_reg
  ) + 20'd1))
  else $error("counter: count %0d -> %0d", $past(cycle_count_reg), cycle_count_reg);

  a_slot_word :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      slot_load |=> m_count_valid && m_count_data[19:0] == $past(
      cycle_count_reg
  ) && m_count_data[22] == $past(
      count_complete
  ))
  else $error("counter: slot word %h is not the pulse cycle's count", m_count_data);

  a_latest_follows_pulse :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      boundary_pulse |=> latest_count == $past(
      cycle_count_reg
  ) && latest_complete == $past(
      count_complete
  ))
  else $error("counter: latest count %0d not the pulse cycle's count", latest_count);

  a_slot_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_count_valid && !m_count_ready |=> m_count_valid && $stable(
      m_count_data
  ))
  else $error("counter: count word withdrawn or changed before it was taken");

  // Complete means one Gray step of the window index since the previous
  // boundary pulse, which itself followed rst_sys.
  a_complete_one_step :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      count_complete |-> started_reg && index_synced == {index_prev_reg[0], ~index_prev_reg[1]})
  else $error("counter: complete count word without a single index step");

  a_first_word_incomplete :
  assert property (@(posedge clk_sys) rst_sys |=> !started_reg)
  else $error("counter: started set after rst_sys");

  a_slot_empty_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !m_count_valid)
  else $error("counter: count word offered after rst_sys");

endmodule

bind vox_fmon_counter vox_fmon_counter_chk u_counter_chk (.*);
