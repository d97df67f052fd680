// Bound checker for vox_fmon_evt_arb: valid/ready rules on m_evt and on the
// two input streams, fixed priority FIFO > config, and the output register
// taking exactly the granted record.

module vox_fmon_evt_arb_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        s_fifo_valid,
    input logic        s_fifo_ready,
    input logic [31:0] s_fifo_data,
    input logic        s_cfg_rec_valid,
    input logic        s_cfg_rec_ready,
    input logic [31:0] s_cfg_rec_data,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data
);

  wire fifo_take = s_fifo_valid && s_fifo_ready;
  wire cfg_take = s_cfg_rec_valid && s_cfg_rec_ready;
  wire any_take = fifo_take || cfg_take;
  wire any_valid = s_fifo_valid || s_cfg_rec_valid;
  wire slot_free = !m_evt_valid || m_evt_ready;

  a_m_evt_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ))
  else $error("evt_arb: m_evt record withdrawn or changed while stalled");

  a_fifo_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_fifo_valid && !s_fifo_ready |=> s_fifo_valid && $stable(
      s_fifo_data
  ))
  else $error("evt_arb: FIFO record withdrawn or changed before it was taken");

  a_cfg_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_rec_valid && !s_cfg_rec_ready |=> s_cfg_rec_valid && $stable(
      s_cfg_rec_data
  ))
  else $error("evt_arb: config record withdrawn or changed before it was taken");

  a_one_grant :
  assert property (@(posedge clk_sys) disable iff (rst_sys) !(fifo_take && cfg_take))
  else $error("evt_arb: both sources taken in one cycle");

  a_cfg_below_fifo :
  assert property (@(posedge clk_sys) disable iff (rst_sys) cfg_take |-> !s_fifo_valid)
  else $error("evt_arb: config record taken while a FIFO record waits");

  a_take_when_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys) slot_free && any_valid |-> any_take)
  else $error("evt_arb: output register free but no record taken");

  a_no_take_when_stalled :
  assert property (@(posedge clk_sys) disable iff (rst_sys) !slot_free |-> !any_take)
  else $error("evt_arb: record taken while m_evt is stalled");

  a_output_is_taken_record :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      any_take |=> m_evt_valid && m_evt_data == $past(
      fifo_take ? s_fifo_data : s_cfg_rec_data
  ))
  else $error("evt_arb: m_evt_data %h is not the record taken", m_evt_data);

  a_output_empties :
  assert property (@(posedge clk_sys) disable iff (rst_sys) slot_free && !any_take |=> !m_evt_valid)
  else $error("evt_arb: m_evt_valid high with no record taken");

  a_m_evt_valid_low_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !m_evt_valid)
  else $error("evt_arb: m_evt_valid high after a rst_sys edge");

endmodule

bind vox_fmon_evt_arb vox_fmon_evt_arb_chk u_evt_arb_chk (.*);
