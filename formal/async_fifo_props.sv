// Proof harness for vox_async_fifo: one Gray bit a clock on each pointer, no
// write into a full FIFO and no read of an empty one, and every accepted
// word read exactly once, in order (one tracked word, picked freely). Both
// clocks are free inputs of the multiclock model.

module vox_async_fifo_props #(
    parameter int WIDTH = 32,
    parameter int ADDR_WIDTH = 2,
    // The tracked-word proof runs at WIDTH 1: the FIFO never looks at the
    // data, so each data bit is its own copy of the one-bit FIFO.
    parameter bit TRACK_WORD = 1'b1
) (
    input logic                wr_clk,
    input logic                rd_clk,
    input logic                rd_rst,
    input logic                wr_rst,
    input logic                s_wr_valid,
    input logic [   WIDTH-1:0] s_wr_data,
    input logic                wr_full,
    input logic                m_rd_valid,
    input logic                m_rd_ready,
    input logic [   WIDTH-1:0] m_rd_data,
    // internal pointers
    input logic [ADDR_WIDTH:0] wr_gray_reg,
    input logic [ADDR_WIDTH:0] rd_gray_reg,
    input logic [ADDR_WIDTH:0] wr_bin,
    input logic [ADDR_WIDTH:0] rd_bin_reg
);

  localparam int DEPTH = 1 << ADDR_WIDTH;
  // Word counts as wide as the pointers: they change by one at most per
  // edge of each side, so an occupancy leaving 0 .. DEPTH shows first as
  // DEPTH + 1 or as all ones, both above DEPTH.
  localparam int COUNT_WIDTH = ADDR_WIDTH + 1;
  localparam int RST_MIN_CYCLES = 4;

  // ------------------------------------------------------------ environment
  // The specification holds the read-side reset for at least four read
  // clocks, from power-up and at every assertion.
  logic [2:0] rd_edges = 3'd0;
  logic [2:0] rst_run = 3'd0;

  always @(posedge rd_clk) begin
    if (rd_edges != 3'(RST_MIN_CYCLES)) rd_edges <= rd_edges + 3'd1;
    if (!rd_rst) rst_run <= 3'd0;
    else if (rst_run != 3'(RST_MIN_CYCLES)) rst_run <= rst_run + 3'd1;
  end

  always_comb begin
    m_reset_at_power_up : assume (rd_edges == 3'(RST_MIN_CYCLES) || rd_rst);
    m_reset_held : assume (rst_run == 3'd0 || rst_run == 3'(RST_MIN_CYCLES) || rd_rst);
  end

  // ------------------------------------------------------------ word stream
  // Accepted writes and read handshakes counted at the ports, each reset
  // with its own side. The tracked word is the accepted write numbered
  // tracked_index, a free constant; it must be the read numbered the same.
  wire                    wr_accepted = s_wr_valid && !wr_full;
  wire                    rd_taken = m_rd_valid && m_rd_ready;

  logic [COUNT_WIDTH-1:0] tracked_index;
  logic [COUNT_WIDTH-1:0] wr_count = '0;
  logic [COUNT_WIDTH-1:0] rd_count = '0;
  logic                   tracked_written = 1'b0;
  logic [      WIDTH-1:0] tracked_data;
  logic                   tracked_mismatch = 1'b0;
  logic                   tracked_read = 1'b0;

  always @(posedge wr_clk) tracked_index <= tracked_index;

  always @(posedge wr_clk or posedge wr_rst) begin
    if (wr_rst) begin
      wr_count        <= '0;
      tracked_written <= 1'b0;
    end else if (wr_accepted) begin
      wr_count <= wr_count + 1'b1;
      if (wr_count == tracked_index) tracked_written <= 1'b1;
    end
  end

  always @(posedge wr_clk) begin
    if (!wr_rst && wr_accepted && wr_count == tracked_index) tracked_data <= s_wr_data;
  end

  always @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_count <= '0;
    end else if (rd_taken) begin
      rd_count <= rd_count + 1'b1;
    end
    tracked_read <= !rd_rst && rd_taken && rd_count == tracked_index;
    tracked_mismatch <= !rd_rst && rd_taken && rd_count == tracked_index &&
        (!tracked_written || m_rd_data != tracked_data);
  end

  wire  [COUNT_WIDTH-1:0] words_held = wr_count - rd_count;
  // Checked once the power-up reset has reached both sides.
  wire                    running = (rd_edges == 3'(RST_MIN_CYCLES));

  // ------------------------------------------------------------ pointers
  // Each pointer as its own clock last sampled it: between edges the
  // difference is the change that edge made.
  logic [   ADDR_WIDTH:0] wr_gray_before_edge;
  logic [   ADDR_WIDTH:0] rd_gray_before_edge;
  logic                   wr_rst_at_edge = 1'b1;
  logic                   rd_rst_at_edge = 1'b1;

  always @(posedge wr_clk or posedge wr_rst) begin
    if (wr_rst) wr_rst_at_edge <= 1'b1;
    else wr_rst_at_edge <= 1'b0;
  end

  always @(posedge wr_clk) wr_gray_before_edge <= wr_gray_reg;

  always @(posedge rd_clk) begin
    rd_gray_before_edge <= rd_gray_reg;
    rd_rst_at_edge      <= rd_rst;
  end

  function automatic int bits_set(input logic [ADDR_WIDTH:0] value);
    int count = 0;
    for (int i = 0; i <= ADDR_WIDTH; i++) count += int'(value[i]);
    return count;
  endfunction

  wire [ADDR_WIDTH:0] pointer_words = wr_bin - rd_bin_reg;

  always_comb begin
    // Away from reset (which may clear a pointer at once), each edge moves a
    // Gray pointer by at most one bit, so a synchronizer sampling it at any
    // time sees the old or the new value.
    a_wr_gray_one_bit :
    assert (wr_rst || wr_rst_at_edge || bits_set(wr_gray_reg ^ wr_gray_before_edge) <= 1);
    a_rd_gray_one_bit : assert (rd_rst_at_edge || bits_set(rd_gray_reg ^ rd_gray_before_edge) <= 1);
    a_wr_gray_encodes_bin : assert (wr_gray_reg == (wr_bin ^ (wr_bin >> 1)));
    // No write into a full FIFO: the writer never laps the reader, counted
    // at the ports and by the pointers.
    a_words_within_depth : assert (!running || words_held <= COUNT_WIDTH'(DEPTH));
    a_pointers_within_depth : assert (!running || 32'(pointer_words) <= DEPTH);
    // No read of an empty FIFO.
    a_no_read_when_empty :
    assert (!(running && m_rd_valid) || (words_held != '0 && pointer_words != '0));
    // The read numbered tracked_index returns the write numbered the same.
    if (TRACK_WORD) begin
      a_tracked_word_in_order : assert (!tracked_mismatch);
    end
  end

  // Reachability, for the cover task: full, and the tracked word read from
  // a storage entry used for the second time.
  always_comb begin
    c_full : cover (running && wr_full && words_held == COUNT_WIDTH'(DEPTH));
    if (TRACK_WORD) begin
      c_tracked_read_second_lap :
      cover (running && tracked_read && tracked_written && tracked_index == COUNT_WIDTH'(DEPTH + 1));
    end
  end

endmodule
