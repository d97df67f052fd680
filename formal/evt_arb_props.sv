// Proof harness for vox_scan_evt_arb: m_evt_valid and m_evt_data held until
// m_evt_ready, every granted record on the output register one edge later,
// fixed priority guard > FIFO > config, and no record taken or made up
// outside a free output register.

module vox_scan_evt_arb_props (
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

  wire         guard_take = s_guard_valid && s_guard_ready;
  wire         fifo_take = s_fifo_valid && s_fifo_ready;
  wire         cfg_take = s_cfg_rec_valid && s_cfg_rec_ready;
  wire         any_take = guard_take || fifo_take || cfg_take;
  wire         any_valid = s_guard_valid || s_fifo_valid || s_cfg_rec_valid;
  // The output register can take a record: empty, or emptied on this edge.
  wire         slot_free = !m_evt_valid || m_evt_ready;
  wire  [31:0] taken_data = guard_take ? s_guard_data : fifo_take ? s_fifo_data : s_cfg_rec_data;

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
    past_stalled    <= m_evt_valid && !m_evt_ready;
    past_take       <= any_take;
    past_slot_free  <= slot_free;
    past_m_data     <= m_evt_data;
    past_taken_data <= taken_data;
  end

  wire checked = past_valid && !past_rst;

  always_comb begin
    // Output stream rules.
    a_m_valid_held : assert (!(checked && past_stalled) || m_evt_valid);
    a_m_data_held : assert (!(checked && past_stalled) || m_evt_data == past_m_data);
    // No record dropped: what is granted is on the output next.
    a_granted_on_output :
    assert (!(checked && past_take) || (m_evt_valid && m_evt_data == past_taken_data));
    // No record made up: a free register with no grant empties.
    a_no_record_made_up : assert (!(checked && past_slot_free && !past_take) || !m_evt_valid);
    a_valid_low_after_reset : assert (!(past_valid && past_rst) || !m_evt_valid);
    // Grants (combinational, from the current inputs and register). Fixed
    // priority, one grant at most, and a free register always takes the
    // highest waiting source.
    if (!rst_sys) begin
      a_guard_ready : assert (s_guard_ready == (slot_free && s_guard_valid));
      a_fifo_ready : assert (s_fifo_ready == (slot_free && s_fifo_valid && !s_guard_valid));
      a_cfg_ready :
      assert (s_cfg_rec_ready == (slot_free && s_cfg_rec_valid && !s_fifo_valid && !s_guard_valid));
      a_take_when_free : assert (!(slot_free && any_valid) || any_take);
    end
  end

  always_comb begin
    c_stall_then_take :
    cover (checked && past_stalled && m_evt_ready && fifo_take && s_cfg_rec_valid);
  end

endmodule

bind vox_scan_evt_arb vox_scan_evt_arb_props u_props (.*);
