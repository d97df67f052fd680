// Asynchronous FIFO of 2^ADDR_WIDTH entries of WIDTH bits, from a write clock
// that cannot be held back (no ready) to a read clock. Gray pointers, each Gray
// bit through its own vox_sync_bit; both sides reset from the read side, and
// wr_full reads 1 while the write side is in reset.

module vox_async_fifo #(
    parameter integer WIDTH = 32,
    parameter integer ADDR_WIDTH = 2
) (
    input  wire             wr_clk,
    input  wire             rd_clk,
    input  wire             rd_rst,
    output wire             wr_rst,
    input  wire             s_wr_valid,
    input  wire [WIDTH-1:0] s_wr_data,
    output wire             wr_full,
    output wire             m_rd_valid,
    input  wire             m_rd_ready,
    output wire [WIDTH-1:0] m_rd_data
);

  localparam integer DEPTH = 1 << ADDR_WIDTH;
  // One wrap bit above the address tells full from empty.
  localparam integer PTR_WIDTH = ADDR_WIDTH + 1;
  localparam integer SYNC_STAGES = 2;
  localparam [PTR_WIDTH-1:0] PTR_ONE = {{(PTR_WIDTH - 1) {1'b0}}, 1'b1};
  // Full when the write Gray pointer equals the read Gray pointer with its
  // two top bits inverted (one lap ahead).
  localparam [PTR_WIDTH-1:0] GRAY_FULL_MASK = {2'b11, {(PTR_WIDTH - 2) {1'b0}}};

  generate
    if (WIDTH < 1) begin : g_bad_width
      vox_param_error_async_fifo_width_must_be_positive u_param_error ();
    end
    if (ADDR_WIDTH < 1 || ADDR_WIDTH > 4) begin : g_bad_addr_width
      vox_param_error_async_fifo_addr_width_must_be_1_to_4 u_param_error ();
    end
  endgenerate

  // rd_rst is a synchronous reset that may come from decode logic; it is
  // registered so that the write side sees a glitch-free flop output.
  reg rd_rst_reg;

  // Write side. Its pointer takes wr_rst asynchronously: wr_clk may be
  // stopped while rd_rst is asserted, and both sides of a Gray FIFO must be
  // reset together or the pointer relation breaks. wr_rst is released on
  // wr_clk by the reset synchronizer, so the release is an ordinary
  // synchronous edge. The write pointer is held in Gray code only: one
  // increment changes one flop, so a write strobe that moves inside a write
  // edge's setup window leaves the pointer at the old or the new value, never
  // split. The binary form is decoded.
  reg [PTR_WIDTH-1:0] wr_gray_reg;
  reg [PTR_WIDTH-1:0] wr_gray_next;
  reg [PTR_WIDTH-1:0] wr_bin;
  reg [PTR_WIDTH-1:0] wr_bin_inc;
  reg [PTR_WIDTH-1:0] wr_gray_flip;
  wire [PTR_WIDTH-1:0] rd_gray_synced;

  // Read side, reset synchronously by rd_rst.
  reg [PTR_WIDTH-1:0] rd_bin_reg;
  reg [PTR_WIDTH-1:0] rd_bin_next;
  reg [PTR_WIDTH-1:0] rd_gray_reg;
  reg [PTR_WIDTH-1:0] rd_gray_next;
  wire [PTR_WIDTH-1:0] wr_gray_synced;

  // A write while full is ignored; the producer is expected to check wr_full.
  // A write side in reset counts as full, so that a producer refuses the
  // write (and can report it) instead of losing it without a word.
  wire wr_accept = s_wr_valid & ~wr_full;
  wire rd_accept = m_rd_valid & m_rd_ready;

  always @(posedge rd_clk) begin
    rd_rst_reg <= rd_rst;
  end

  vox_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wr_rst_sync (
      .clk    (wr_clk),
      .rst_in (rd_rst_reg),
      .rst_out(wr_rst)
  );

  // The release takes as many write edges as the read-pointer synchronizer
  // has stages, so the first write after reset sees a settled read pointer.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < PTR_WIDTH; bit_index = bit_index + 1) begin : g_ptr_sync
      vox_sync_bit #(
          .STAGES(SYNC_STAGES)
      ) u_wr_gray_sync (
          .clk(rd_clk),
          .d  (wr_gray_reg[bit_index]),
          .q  (wr_gray_synced[bit_index])
      );
      vox_sync_bit #(
          .STAGES(SYNC_STAGES)
      ) u_rd_gray_sync (
          .clk(wr_clk),
          .d  (rd_gray_reg[bit_index]),
          .q  (rd_gray_synced[bit_index])
      );
    end
  endgenerate

  // Gray to binary: each binary bit is the XOR of the Gray bits at and above
  // it. The bit an increment flips depends on the pointer alone; the strobe
  // only gates it.
  integer bit_pos;
  always @(*) begin
    wr_bin[PTR_WIDTH-1] = wr_gray_reg[PTR_WIDTH-1];
    for (bit_pos = PTR_WIDTH - 2; bit_pos >= 0; bit_pos = bit_pos - 1) begin
      wr_bin[bit_pos] = wr_bin[bit_pos+1] ^ wr_gray_reg[bit_pos];
    end
    wr_bin_inc   = wr_bin + PTR_ONE;
    wr_gray_flip = wr_gray_reg ^ (wr_bin_inc ^ (wr_bin_inc >> 1));
    wr_gray_next = wr_gray_reg ^ (wr_gray_flip & {PTR_WIDTH{wr_accept}});
  end

  always @(posedge wr_clk or posedge wr_rst) begin
    if (wr_rst) begin
      wr_gray_reg <= {PTR_WIDTH{1'b0}};
    end else begin
      wr_gray_reg <= wr_gray_next;
    end
  end

  // wr_rst asserts asynchronously: a producer flop that samples wr_full at
  // that moment may resolve either way, a write refused (which the producer
  // may mark lost) or a write taken and discarded with the reset's contents.
  assign wr_full = wr_rst | (wr_gray_reg == (rd_gray_synced ^ GRAY_FULL_MASK));

  always @(*) begin
    rd_bin_next = rd_bin_reg;
    if (rd_accept) begin
      rd_bin_next = rd_bin_reg + PTR_ONE;
    end
    rd_gray_next = rd_bin_next ^ (rd_bin_next >> 1);
  end

  always @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_bin_reg  <= {PTR_WIDTH{1'b0}};
      rd_gray_reg <= {PTR_WIDTH{1'b0}};
    end else begin
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= rd_gray_next;
    end
  end

  // The synchronized write pointer lags the real one, so an entry counts as
  // present only after its write has crossed: it is stable when read. Valid is
  // held low during rd_rst, while the synchronizers still settle.
  assign m_rd_valid = ~rd_rst & (rd_gray_reg != wr_gray_synced);

  vox_regfile #(
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH     (WIDTH)
  ) u_storage (
      .wclk (wr_clk),
      .we   (wr_accept),
      .waddr(wr_bin[ADDR_WIDTH-1:0]),
      .wdata(s_wr_data),
      .raddr(rd_bin_reg[ADDR_WIDTH-1:0]),
      .rdata(m_rd_data)
  );

endmodule
