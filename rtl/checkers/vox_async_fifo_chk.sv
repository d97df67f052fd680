// Bound checker for vox_async_fifo: Gray pointers change at most one bit a
// clock of their domain, full while the write side is in reset, no write when
// full, no read when empty, occupancy never above the depth, and the read
// stream's valid/ready rules.

module vox_async_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int ADDR_WIDTH = 2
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
    input logic [ADDR_WIDTH:0] wr_bin,
    input logic [ADDR_WIDTH:0] wr_gray_reg,
    input logic [ADDR_WIDTH:0] rd_bin_reg,
    input logic [ADDR_WIDTH:0] rd_gray_reg
);

  localparam logic [ADDR_WIDTH:0] DEPTH = 1 << ADDR_WIDTH;

  // rd_rst at the previous rd_clk edge: the read side leaves reset one edge
  // after rd_rst falls, and $past across that edge still sees reset values.
  logic rd_rst_prev = 1'b1;
  // The write pointers start from random values until they have reacted to
  // wr_rst (its rising edge, or a tck edge with wr_rst high).
  logic wr_rst_seen = 1'b0;
  // Entries actually held, from the real (not synchronized) pointers.
  wire [ADDR_WIDTH:0] occupancy = wr_bin - rd_bin_reg;
  wire wr_side_running = wr_rst_seen && !wr_rst;
  wire both_sides_reset_done = wr_side_running && !rd_rst && !rd_rst_prev;

  always @(posedge rd_clk) rd_rst_prev <= rd_rst;
  always @(posedge wr_clk or posedge wr_rst) if (wr_rst) wr_rst_seen <= 1'b1;
  // wr_rst at the previous wr_clk edge: a first reset seen at one edge only
  // (wr_clk running before rd_clk's first edge) leaves $past at a random value.
  logic wr_rst_prev = 1'b1;
  always @(posedge wr_clk) wr_rst_prev <= wr_rst;

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_side_running || wr_rst_prev) $countones(
      wr_gray_reg ^ $past(wr_gray_reg)
  ) <= 1)
  else $error("async_fifo: write Gray pointer %b -> %b", $past(wr_gray_reg), wr_gray_reg);

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (rd_rst || rd_rst_prev) $countones(
      rd_gray_reg ^ $past(rd_gray_reg)
  ) <= 1)
  else $error("async_fifo: read Gray pointer %b -> %b", $past(rd_gray_reg), rd_gray_reg);

  a_wr_gray_matches_bin :
  assert property (@(posedge wr_clk) disable iff (!wr_side_running) wr_gray_reg == (wr_bin ^ (wr_bin >> 1)))
  else $error("async_fifo: write Gray %b does not encode binary %b", wr_gray_reg, wr_bin);

  a_rd_gray_matches_bin :
  assert property (@(posedge rd_clk) disable iff (rd_rst || rd_rst_prev)
      rd_gray_reg == (rd_bin_reg ^ (rd_bin_reg >> 1)))
  else $error("async_fifo: read Gray %b does not encode binary %b", rd_gray_reg, rd_bin_reg);

  // The write side in reset refuses every write: it reads as full.
  a_full_in_reset :
  assert property (@(posedge wr_clk) wr_rst |-> wr_full)
  else $error("async_fifo: wr_full low while the write side is in reset");

  // The producer must not write into a full FIFO: the write would be lost.
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_side_running) !(s_wr_valid && wr_full))
  else $error("async_fifo: write while full (data %h)", s_wr_data);

  // Valid only while the real FIFO holds an entry, so no read of an empty one.
  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!both_sides_reset_done)
      m_rd_valid |-> occupancy != 0)
  else $error("async_fifo: m_rd_valid with the FIFO empty (wr=%0d rd=%0d)", wr_bin, rd_bin_reg);

  // Full must be flagged before the writer laps the reader.
  a_full_when_depth :
  assert property (@(posedge wr_clk) disable iff (!both_sides_reset_done)
      occupancy == DEPTH |-> wr_full)
  else $error("async_fifo: %0d entries but wr_full low", occupancy);

  a_occupancy_tck :
  assert property (@(posedge wr_clk) disable iff (!both_sides_reset_done) occupancy <= DEPTH)
  else $error("async_fifo: occupancy %0d at tck (wr=%0d rd=%0d)", occupancy, wr_bin, rd_bin_reg);

  a_occupancy_sys :
  assert property (@(posedge rd_clk) disable iff (!both_sides_reset_done) occupancy <= DEPTH)
  else $error("async_fifo: occupancy %0d at rd_clk (wr=%0d rd=%0d)", occupancy, wr_bin, rd_bin_reg);

  // The read pointer moves only on a handshake.
  a_rd_moves_on_handshake :
  assert property (@(posedge rd_clk) disable iff (rd_rst || rd_rst_prev) rd_bin_reg != $past(
      rd_bin_reg
  ) |-> $past(
      m_rd_valid && m_rd_ready
  ))
  else $error("async_fifo: read pointer moved without a handshake");

  a_rd_valid_held :
  assert property (@(posedge rd_clk) disable iff (rd_rst) m_rd_valid && !m_rd_ready |=> m_rd_valid)
  else $error("async_fifo: m_rd_valid dropped without a handshake");

  a_rd_data_stable :
  assert property (@(posedge rd_clk) disable iff (rd_rst) m_rd_valid && !m_rd_ready |=> $stable(
      m_rd_data
  ))
  else
    $error(
        "async_fifo: m_rd_data changed from %h to %h while stalled", $past(m_rd_data), m_rd_data
    );

  // Port-level order: each accepted write is kept in a reference memory at
  // its write number, counted from the handshakes and reset with its side,
  // and the read with the same number must return it, after it was written
  // and with no more than the depth outstanding. Twice the depth of
  // numbers keeps an unread word from being overwritten meanwhile.
  localparam int unsigned REF_DEPTH = 2 * (1 << ADDR_WIDTH);

  logic [WIDTH-1:0] ref_mem[REF_DEPTH];

  int unsigned ref_wr_count = 0;
  int unsigned ref_rd_count = 0;
  wire [WIDTH-1:0] ref_expected = ref_mem[ref_rd_count%REF_DEPTH];

  always @(posedge wr_clk or posedge wr_rst) begin
    if (wr_rst) ref_wr_count <= 0;
    else if (s_wr_valid && !wr_full) ref_wr_count <= ref_wr_count + 1;
  end

  always @(posedge wr_clk) begin
    if (!wr_rst && s_wr_valid && !wr_full) ref_mem[ref_wr_count%REF_DEPTH] <= s_wr_data;
  end

  always @(posedge rd_clk) begin
    if (rd_rst) ref_rd_count <= 0;
    else if (m_rd_valid && m_rd_ready) ref_rd_count <= ref_rd_count + 1;
  end

  a_words_within_depth :
  assert property (@(posedge rd_clk) disable iff (!both_sides_reset_done)
      ref_wr_count - ref_rd_count <= DEPTH)
  else
    $error("async_fifo: %0d words accepted, %0d read: above the depth", ref_wr_count, ref_rd_count);

  a_read_in_write_order :
  assert property (@(posedge rd_clk) disable iff (!both_sides_reset_done)
      m_rd_valid && m_rd_ready |-> ref_rd_count < ref_wr_count && m_rd_data == ref_expected)
  else
    $error(
        "async_fifo: read %0d returned %h, write %0d was %h (%0d written)",
        ref_rd_count,
        m_rd_data,
        ref_rd_count,
        ref_expected,
        ref_wr_count
    );

  a_rd_valid_low_in_reset :
  assert property (@(posedge rd_clk) rd_rst |-> !m_rd_valid)
  else $error("async_fifo: m_rd_valid high during rd_rst");

endmodule

bind vox_async_fifo vox_async_fifo_chk #(
    .WIDTH(WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_async_fifo_chk (.*);
