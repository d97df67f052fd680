// Proof harness for vox_evt_arb: m_valid and m_data held until m_ready,
// every granted record on the output register one edge later, fixed priority
// (input 0 highest) with at most one grant, and no record taken or made up
// outside a free output register.

module vox_evt_arb_props #(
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
  // The output register can take a record: empty, or emptied on this edge.
  wire slot_free = !m_valid || m_ready;

  logic [31:0] taken_data;
  always_comb begin
    taken_data = '0;
    for (int i = 0; i < N_IN; i++) if (take[i]) taken_data = s_data[32*i+:32];
  end

  logic        past_valid = 1'b0;
  logic        past_rst;
  logic        past_stalled;
  logic        past_take;
  logic        past_slot_free;
  logic [31:0] past_m_data;
  logic [31:0] past_taken_data;

  always @(posedge clk_sys) begin
    past_valid      <= 1'b1;
    past_rst        <= rst_sys;
    past_stalled    <= m_valid && !m_ready;
    past_take       <= any_take;
    past_slot_free  <= slot_free;
    past_m_data     <= m_data;
    past_taken_data <= taken_data;
  end

  wire checked = past_valid && !past_rst;

  always_comb begin
    // Output stream rules.
    a_m_valid_held : assert (!(checked && past_stalled) || m_valid);
    a_m_data_held : assert (!(checked && past_stalled) || m_data == past_m_data);
    // No record dropped: what is granted is on the output next.
    a_granted_on_output :
    assert (!(checked && past_take) || (m_valid && m_data == past_taken_data));
    // No record made up: a free register with no grant empties.
    a_no_record_made_up : assert (!(checked && past_slot_free && !past_take) || !m_valid);
    a_valid_low_after_reset : assert (!(past_valid && past_rst) || !m_valid);
    // Grants (combinational, from the current inputs and register): one at
    // most, and a free register always takes the highest waiting input.
    if (!rst_sys) begin
      a_ready_onehot0 : assert ((s_ready & (s_ready - 1'b1)) == 0);
      a_take_when_free : assert (!(slot_free && any_valid) || any_take);
    end
  end

  // Fixed priority: input i is ready exactly when the register is free, it
  // has a record and no lower-numbered input has one.
  for (genvar i = 0; i < N_IN; i++) begin : g_ready
    wire lower_valid;
    if (i == 0) begin : g_first
      assign lower_valid = 1'b0;
    end else begin : g_rest
      assign lower_valid = |s_valid[i-1:0];
    end
    always_comb begin
      if (!rst_sys) begin
        a_ready : assert (s_ready[i] == (slot_free && s_valid[i] && !lower_valid));
      end
    end
  end

  always_comb begin
    c_stall_then_take : cover (checked && past_stalled && m_ready && take[1] && s_valid[N_IN-1]);
  end

endmodule

bind vox_evt_arb vox_evt_arb_props #(.N_IN(N_IN)) u_props (.*);
