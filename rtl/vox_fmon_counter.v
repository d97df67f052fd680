// clk_sys cycle counter: counts clk_sys edges between successive window
// boundaries seen through the window index's synchronizers, and offers each
// count, with its window index and a completeness flag, to the count bundle
// through a one-word snapshot slot.

module vox_fmon_counter (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire [ 1:0] window_index,
    output wire        m_count_valid,
    input  wire        m_count_ready,
    output wire [22:0] m_count_data,
    output wire [19:0] latest_count,
    output wire        latest_complete
);

  `include "vox_fmon_defs.vh"

  localparam integer SYNC_STAGES = 2;
  localparam [COUNT_WIDTH-1:0] COUNT_ONE = 1;

  // ------------------------------------------------------------ boundary
  // The index is Gray coded and moves one step per window, so one bit at a
  // time changes and each bit's synchronizer yields either the old or the new
  // index, never a mix.
  wire [WINDOW_INDEX_WIDTH-1:0] index_synced;

  genvar bit_index;
  generate
    for (
        bit_index = 0; bit_index < WINDOW_INDEX_WIDTH; bit_index = bit_index + 1
    ) begin : g_index_sync
      vox_sync_bit #(
          .STAGES(SYNC_STAGES)
      ) u_index_sync (
          .clk(clk_sys),
          .d  (window_index[bit_index]),
          .q  (index_synced[bit_index])
      );
    end
  endgenerate

  // Change detector. It follows the synchronizers on every edge, rst_sys
  // included, so it holds the settled index at release and no false pulse
  // follows the release.
  reg [WINDOW_INDEX_WIDTH-1:0] index_prev_reg;

  always @(posedge clk_sys) begin
    index_prev_reg <= index_synced;
  end

  wire boundary_pulse = (index_synced != index_prev_reg);
  // A change of more than one Gray step means this clk_sys missed a
  // boundary: the count spans more than one window and is never complete.
  wire index_one_step = (index_synced == {index_prev_reg[0], ~index_prev_reg[1]});

  // ------------------------------------------------------------ count
  // In the pulse cycle the counter holds the clk_sys edges since the previous
  // pulse; it restarts at 1 on the edge that ends the pulse cycle. It
  // saturates rather than wraps, so a clk_sys far too fast can only read high.
  reg [COUNT_WIDTH-1:0] cycle_count_reg;
  reg [COUNT_WIDTH-1:0] cycle_count_next;
  // A pulse has been seen since rst_sys: the next count starts at a
  // boundary.
  reg started_reg;

  always @* begin
    if (boundary_pulse) begin
      cycle_count_next = COUNT_ONE;
    end else if (cycle_count_reg != COUNT_MAX) begin
      cycle_count_next = cycle_count_reg + COUNT_ONE;
    end else begin
      cycle_count_next = cycle_count_reg;
    end
  end

  wire count_complete = started_reg && index_one_step;
  wire [COUNT_WORD_WIDTH-1:0] count_word = {count_complete, index_synced, cycle_count_reg};

  // ------------------------------------------------------------ snapshot slot
  // One word waits for the bundle. A pulse that finds the slot still full
  // drops its count: the reference domain then times that window out, which
  // only happens for a clk_sys far too slow for the handshake.
  reg slot_valid_reg;
  reg [COUNT_WORD_WIDTH-1:0] slot_word_reg;
  reg [COUNT_WIDTH-1:0] latest_count_reg;
  reg latest_complete_reg;

  wire slot_load = boundary_pulse && (!slot_valid_reg || m_count_ready);

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      cycle_count_reg     <= COUNT_ONE;
      started_reg         <= 1'b0;
      slot_valid_reg      <= 1'b0;
      slot_word_reg       <= {COUNT_WORD_WIDTH{1'b0}};
      latest_count_reg    <= {COUNT_WIDTH{1'b0}};
      latest_complete_reg <= 1'b0;
    end else begin
      cycle_count_reg <= cycle_count_next;
      if (boundary_pulse) begin
        started_reg         <= 1'b1;
        latest_count_reg    <= cycle_count_reg;
        latest_complete_reg <= count_complete;
      end
      if (slot_load) begin
        slot_valid_reg <= 1'b1;
        slot_word_reg  <= count_word;
      end else if (m_count_ready) begin
        slot_valid_reg <= 1'b0;
      end
    end
  end

  assign m_count_valid   = slot_valid_reg;
  assign m_count_data    = slot_word_reg;
  assign latest_count    = latest_count_reg;
  assign latest_complete = latest_complete_reg;

endmodule
