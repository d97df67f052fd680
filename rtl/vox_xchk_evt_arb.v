// Event arbiter: merges the discrepancy (bucket), self-test and config record
// streams onto m_evt with fixed priority bucket > self-test > config.
// m_evt_valid and m_evt_data are flop outputs, so no path runs from
// m_evt_ready to them.

module vox_xchk_evt_arb (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire        s_bucket_valid,
    output wire        s_bucket_ready,
    input  wire [31:0] s_bucket_data,
    input  wire        s_selftest_valid,
    output wire        s_selftest_ready,
    input  wire [31:0] s_selftest_data,
    input  wire        s_cfg_rec_valid,
    output wire        s_cfg_rec_ready,
    input  wire [31:0] s_cfg_rec_data,
    output wire        m_evt_valid,
    input  wire        m_evt_ready,
    output wire [31:0] m_evt_data
);

  localparam integer DATA_WIDTH = 32;

  reg m_evt_valid_reg;
  reg m_evt_valid_next;
  reg [DATA_WIDTH-1:0] m_evt_data_reg;
  reg [DATA_WIDTH-1:0] m_evt_data_next;

  // The output register takes a record when it is empty or being emptied in
  // this cycle; this gives one record a cycle while the sink stays ready.
  wire load_slot = ~m_evt_valid_reg | m_evt_ready;

  // Disagreement and fault records first: they report the safety outputs.
  // Config records last: their source waits without loss, while the other
  // two can only drop.
  wire grant_bucket = s_bucket_valid;
  wire grant_selftest = s_selftest_valid & ~s_bucket_valid;
  wire grant_cfg = s_cfg_rec_valid & ~s_selftest_valid & ~s_bucket_valid;
  wire grant_any = s_bucket_valid | s_selftest_valid | s_cfg_rec_valid;

  assign s_bucket_ready   = load_slot & grant_bucket;
  assign s_selftest_ready = load_slot & grant_selftest;
  assign s_cfg_rec_ready  = load_slot & grant_cfg;

  always @(*) begin
    m_evt_valid_next = m_evt_valid_reg;
    m_evt_data_next  = m_evt_data_reg;
    if (load_slot) begin
      m_evt_valid_next = grant_any;
      if (grant_bucket) begin
        m_evt_data_next = s_bucket_data;
      end else if (grant_selftest) begin
        m_evt_data_next = s_selftest_data;
      end else if (grant_cfg) begin
        m_evt_data_next = s_cfg_rec_data;
      end
    end
  end

  // The data register is reset as well, so that m_evt_data is known from
  // reset on, though it means nothing while m_evt_valid is low.
  always @(posedge clk_sys) begin
    if (rst_sys) begin
      m_evt_valid_reg <= 1'b0;
      m_evt_data_reg  <= {DATA_WIDTH{1'b0}};
    end else begin
      m_evt_valid_reg <= m_evt_valid_next;
      m_evt_data_reg  <= m_evt_data_next;
    end
  end

  assign m_evt_valid = m_evt_valid_reg;
  assign m_evt_data  = m_evt_data_reg;

endmodule
