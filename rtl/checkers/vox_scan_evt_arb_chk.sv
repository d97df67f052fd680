// Bound checker for vox_scan_evt_arb: valid/ready rules on m_evt and on the
// three input streams, fixed priority guard > FIFO > config, and the output
// register taking exactly the granted record.

module vox_scan_evt_arb_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        s_guard_valid,
    input logic        s_guard_ready,
    input logic [31:0] s_guard_data,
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

  wire guard_take = s_guard_valid && s_guard_ready;
  wire fifo_take = s_fifo_valid && s_fifo_ready;
  wire cfg_take = s_cfg_rec_valid && s_cfg_rec_ready;
  wire any_take = guard_take || fifo_take || cfg_take;
  wire any_valid = s_guard_valid || s_fifo_valid || s_cfg_rec_valid;
  wire slot_free = !m_evt_valid || m_evt_ready;

  // Output stream.
  a_m_evt_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_evt_valid && !m_evt_ready |=> m_evt_valid)
  else $error("evt_arb: m_evt_valid dropped without a handshake");

  a_m_evt_data_stable :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_evt_valid && !m_evt_ready |=> $stable(
      m_evt_data
  ))
  else
    $error(
        "evt_arb: m_evt_data changed from %h to %h while stalled", $past(m_evt_data), m_evt_data
    );

  // Input streams: each source holds its record until it is taken.
  a_guard_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_guard_valid && !s_guard_ready |=> s_guard_valid && $stable(
      s_guard_data
  ))
  else $error("evt_arb: guard record withdrawn or changed before it was taken");

  a_fifo_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_fifo_valid && !s_fifo_ready |=> s_fifo_valid && $stable(
      s_fifo_data
  ))
  else $error("evt_arb: FIFO record withdrawn or changed before it was taken");

  a_cfg_rec_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_rec_valid && !s_cfg_rec_ready |=> s_cfg_rec_valid && $stable(
      s_cfg_rec_data
  ))
  else $error("evt_arb: config record withdrawn or changed before it was taken");

  // Arbitration.
  a_one_grant :
  assert property (@(posedge clk_sys) disable iff (rst_sys) $onehot0(
      {guard_take, fifo_take, cfg_take}
  ))
  else $error("evt_arb: several sources taken in one cycle");

  a_fifo_below_guard :
  assert property (@(posedge clk_sys) disable iff (rst_sys) fifo_take |-> !s_guard_valid)
  else $error("evt_arb: FIFO record taken while a guard record waits");

  a_cfg_below_all :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      cfg_take |-> !s_guard_valid && !s_fifo_valid)
  else $error("evt_arb: config record taken while a guard or FIFO record waits");

  // A free output register always takes a waiting record, and a full,
  // stalled one takes none.
  a_take_when_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys) slot_free && any_valid |-> any_take)
  else $error("evt_arb: output register free but no record taken");

  a_no_take_when_stalled :
  assert property (@(posedge clk_sys) disable iff (rst_sys) !slot_free |-> !any_take)
  else $error("evt_arb: record taken while m_evt is stalled");

  // The output register holds exactly the record taken one edge earlier.
  a_output_is_taken_record :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      any_take |=> m_evt_valid &&
      m_evt_data == $past(
      guard_take ? s_guard_data : fifo_take ? s_fifo_data : s_cfg_rec_data
  ))
  else $error("evt_arb: m_evt_data %h is not the record taken", m_evt_data);

  a_output_empties :
  assert property (@(posedge clk_sys) disable iff (rst_sys) slot_free && !any_take |=> !m_evt_valid)
  else $error("evt_arb: m_evt_valid high with no record taken");

  a_m_evt_valid_low_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !m_evt_valid)
  else $error("evt_arb: m_evt_valid high after a rst_sys edge");

endmodule

bind vox_scan_evt_arb vox_scan_evt_arb_chk u_evt_arb_chk (.*);
