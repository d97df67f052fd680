// Bound checker for vox_evt_arb: valid/ready rules on m_evt and on every
// input stream, s_ready one-hot or zero and only for the lowest-numbered
// valid input, the output register taking exactly the granted record, and
// records conserved: every take fills the register, every output handshake
// empties it, nothing else changes it.

module vox_evt_arb_chk #(
    parameter int N_IN = 3
) (
    input logic               clk_sys,
    input logic               rst_sys,
    input logic [   N_IN-1:0] s_valid,
    input logic [   N_IN-1:0] s_ready,
    input logic [32*N_IN-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [       31:0] m_data
);

  wire [N_IN-1:0] take = s_valid & s_ready;
  wire any_take = |take;
  wire any_valid = |s_valid;
  wire slot_free = !m_valid || m_ready;
  wire out_handshake = m_valid && m_ready;
  // The lowest-numbered valid input: the one the priority rule grants.
  wire [N_IN-1:0] lowest_valid = s_valid & (~s_valid + N_IN'(1));

  logic [31:0] taken_data;
  always_comb begin
    taken_data = '0;
    for (int i = 0; i < N_IN; i++) if (take[i]) taken_data = s_data[32*i+:32];
  end

  // Output stream.
  a_m_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_valid && !m_ready |=> m_valid)
  else $error("evt_arb: m_valid dropped without a handshake");

  a_m_data_stable :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_valid && !m_ready |=> $stable(m_data))
  else $error("evt_arb: m_data changed from %h to %h while stalled", $past(m_data), m_data);

  // Input streams: each source holds its record until it is taken (a rule
  // of the source, checked here where the streams meet).
  for (genvar i = 0; i < N_IN; i++) begin : g_input
    a_s_valid_held :
    assert property (@(posedge clk_sys) disable iff (rst_sys)
        s_valid[i] && !s_ready[i] |=> s_valid[i] && $stable(
        s_data[32*i+:32]
    ))
    else $error("evt_arb: input %0d record withdrawn or changed before it was taken", i);
  end

  // Arbitration: one grant at most, only to a valid input, and only to the
  // lowest-numbered valid one.
  a_ready_onehot0 :
  assert property (@(posedge clk_sys) disable iff (rst_sys) $onehot0(s_ready))
  else $error("evt_arb: s_ready %b has more than one bit high", s_ready);

  a_ready_only_valid :
  assert property (@(posedge clk_sys) disable iff (rst_sys) (s_ready & ~s_valid) == '0)
  else $error("evt_arb: s_ready %b high for an input without a record (%b)", s_ready, s_valid);

  a_priority :
  assert property (@(posedge clk_sys) disable iff (rst_sys) any_take |-> take == lowest_valid)
  else $error("evt_arb: input taken %b while %b has priority", take, lowest_valid);

  // A free output register always takes a waiting record, and a full,
  // stalled one takes none.
  a_take_when_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys) slot_free && any_valid |-> any_take)
  else $error("evt_arb: output register free but no record taken");

  a_no_take_when_stalled :
  assert property (@(posedge clk_sys) disable iff (rst_sys) !slot_free |-> !any_take)
  else $error("evt_arb: record taken while m_evt is stalled");

  // The output register holds exactly the record taken one edge earlier,
  // and empties when nothing is taken.
  a_output_is_taken_record :
  assert property (@(posedge clk_sys) disable iff (rst_sys) any_take |=> m_valid && m_data == $past(
      taken_data
  ))
  else $error("evt_arb: m_data %h is not the record taken", m_data);

  a_output_empties :
  assert property (@(posedge clk_sys) disable iff (rst_sys) slot_free && !any_take |=> !m_valid)
  else $error("evt_arb: m_valid high with no record taken");

  a_m_valid_low_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !m_valid)
  else $error("evt_arb: m_valid high after a rst_sys edge");

  // Conservation: records taken minus records handed on since rst_sys is
  // what the output register holds, 0 or 1. A record lost or made twice
  // breaks it.
  logic [1:0] held_count = '0;
  always_ff @(posedge clk_sys) begin
    if (rst_sys) held_count <= '0;
    else held_count <= held_count + 2'(any_take) - 2'(out_handshake);
  end

  a_records_conserved :
  assert property (@(posedge clk_sys) disable iff (rst_sys) held_count == 2'(m_valid))
  else $error("evt_arb: %0d records in flight, m_valid %b", held_count, m_valid);

endmodule

bind vox_evt_arb vox_evt_arb_chk #(.N_IN(N_IN)) u_evt_arb_chk (.*);
