// Event arbiter: merges the guard, event FIFO and config record streams onto
// m_evt with fixed priority guard > FIFO > config. m_evt_valid and
// m_evt_data are flop outputs, so no path runs from m_evt_ready to them.

module vox_scan_evt_arb (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire        s_guard_valid,
    output wire        s_guard_ready,
    input  wire [31:0] s_guard_data,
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
  // this cycle; this gives one record a cycle while the sink stays ready.
  wire load_slot = ~m_evt_valid_reg | m_evt_ready;

  // Guard records first: they report trips of the safety outputs. Config
  // records last: their source waits without loss, while the FIFO can only
  // drop.
  wire grant_guard = s_guard_valid;
  wire grant_fifo = s_fifo_valid & ~s_guard_valid;
  wire grant_cfg = s_cfg_rec_valid & ~s_fifo_valid & ~s_guard_valid;
  wire grant_any = s_guard_valid | s_fifo_valid | s_cfg_rec_valid;

  assign s_guard_ready   = load_slot & grant_guard;
  assign s_fifo_ready    = load_slot & grant_fifo;
  assign s_cfg_rec_ready = load_slot & grant_cfg;

  always @(*) begin
    m_evt_valid_next = m_evt_valid_reg;
    m_evt_data_next  = m_evt_data_reg;
    if (load_slot) begin
      m_evt_valid_next = grant_any;
      if (grant_guard) begin
        m_evt_data_next = s_guard_data;
      end else if (grant_fifo) begin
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
