// Bound checker for vox_xchk_evt_arb: valid/ready rules on m_evt and on the
// three input streams, fixed priority bucket > self-test > config, and the output
// register taking exactly the granted record.

module vox_xchk_evt_arb_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        s_bucket_valid,
    input logic        s_bucket_ready,
    input logic [31:0] s_bucket_data,
    input logic        s_selftest_valid,
    input logic        s_selftest_ready,
    input logic [31:0] s_selftest_data,
    input logic        s_cfg_rec_valid,
    input logic        s_cfg_rec_ready,
    input logic [31:0] s_cfg_rec_data,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [31:0] m_evt_data
);

  wire bucket_take = s_bucket_valid && s_bucket_ready;
  wire selftest_take = s_selftest_valid && s_selftest_ready;
  wire cfg_take = s_cfg_rec_valid && s_cfg_rec_ready;
  wire any_take = bucket_take || selftest_take || cfg_take;
  wire any_valid = s_bucket_valid || s_selftest_valid || s_cfg_rec_valid;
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
  a_bucket_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_bucket_valid && !s_bucket_ready |=> s_bucket_valid && $stable(
      s_bucket_data
  ))
  else $error("evt_arb: bucket record withdrawn or changed before it was taken");

  a_selftest_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_selftest_valid && !s_selftest_ready |=> s_selftest_valid && $stable(
      s_selftest_data
  ))
  else $error("evt_arb: self-test record withdrawn or changed before it was taken");

  a_cfg_rec_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_rec_valid && !s_cfg_rec_ready |=> s_cfg_rec_valid && $stable(
      s_cfg_rec_data
  ))
  else $error("evt_arb: config record withdrawn or changed before it was taken");

  // Arbitration.
  a_one_grant :
  assert property (@(posedge clk_sys) disable iff (rst_sys) $onehot0(
      {bucket_take, selftest_take, cfg_take}
  ))
  else $error("evt_arb: several sources taken in one cycle");

  a_selftest_below_bucket :
  assert property (@(posedge clk_sys) disable iff (rst_sys) selftest_take |-> !s_bucket_valid)
  else $error("evt_arb: self-test record taken while a bucket record waits");

  a_cfg_below_all :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      cfg_take |-> !s_bucket_valid && !s_selftest_valid)
  else $error("evt_arb: config record taken while a bucket or self-test record waits");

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
      bucket_take ? s_bucket_data : selftest_take ? s_selftest_data : s_cfg_rec_data
  ))
  else $error("evt_arb: m_evt_data %h is not the record taken", m_evt_data);

  a_output_empties :
  assert property (@(posedge clk_sys) disable iff (rst_sys) slot_free && !any_take |=> !m_evt_valid)
  else $error("evt_arb: m_evt_valid high with no record taken");

  a_m_evt_valid_low_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !m_evt_valid)
  else $error("evt_arb: m_evt_valid high after a rst_sys edge");

endmodule

bind vox_xchk_evt_arb vox_xchk_evt_arb_chk u_evt_arb_chk (.*);
