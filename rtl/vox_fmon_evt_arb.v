// Record arbiter: merges the record FIFO (reference-domain records) and the
// config records onto m_evt with fixed priority FIFO > config. m_evt_valid
// and m_evt_data are flop outputs, so no path runs from m_evt_ready to them.

module vox_fmon_evt_arb (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire        s_fifo_valid,
    output wire        s_fifo_ready,
    input  wire [31:0] s_fifo_data,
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
  // this cycle: one record a cycle while the sink stays ready.
  wire load_slot = ~m_evt_valid_reg | m_evt_ready;

  // Verdict records first: the FIFO fills while clk_sys cannot drain it and
  // can only drop, while config records wait without loss.
  wire grant_fifo = s_fifo_valid;
  wire grant_cfg = s_cfg_rec_valid & ~s_fifo_valid;

  assign s_fifo_ready    = load_slot & grant_fifo;
  assign s_cfg_rec_ready = load_slot & grant_cfg;

  always @(*) begin
    m_evt_valid_next = m_evt_valid_reg;
    m_evt_data_next  = m_evt_data_reg;
    if (load_slot) begin
      m_evt_valid_next = grant_fifo | grant_cfg;
      if (grant_fifo) begin
        m_evt_data_next = s_fifo_data;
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
