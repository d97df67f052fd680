// Event FIFO: 4 x 32-bit asynchronous FIFO from the TCK domain (write) to
// clk_sys (read). A Gray write pointer, binary and Gray read pointers; each
// Gray bit crosses in its own synchronizer. The write side has no ready.

module vox_scan_evt_fifo (
    input  wire        tck,
    input  wire        clk_sys,
    input  wire        rst_sys,
    output wire        wr_rst,
    input  wire        s_wr_valid,
    input  wire [31:0] s_wr_data,
    output wire        wr_full,
    output wire        m_rd_valid,
    input  wire        m_rd_ready,
    output wire [31:0] m_rd_data
);

  localparam integer DEPTH = 4;
  localparam integer ADDR_WIDTH = 2;
  // One wrap bit above the address tells full from empty.
  localparam integer PTR_WIDTH = ADDR_WIDTH + 1;
  localparam integer DATA_WIDTH = 32;
  localparam integer SYNC_STAGES = 2;
  localparam [PTR_WIDTH-1:0] PTR_ONE = {{(PTR_WIDTH - 1) {1'b0}}, 1'b1};
  // Full when the write Gray pointer equals the read Gray pointer with its
  // two top bits inverted (one lap ahead).
  localparam [PTR_WIDTH-1:0] GRAY_FULL_MASK = {2'b11, {(PTR_WIDTH - 2) {1'b0}}};

  // rst_sys is a synchronous reset that may come from decode logic; it is
  // registered so that the TCK side sees a glitch-free flop output.
  reg rst_sys_reg;

  // Write side (tck). Its pointer takes wr_rst asynchronously: TCK may be
  // stopped while rst_sys is asserted, and both sides of a Gray FIFO must be
  // reset together or the pointer relation breaks. wr_rst is released on tck
  // by the reset synchronizer, so the release is an ordinary synchronous edge.
  // The write pointer is held in Gray code only: one increment changes one
  // flop, so a write strobe that moves inside a tck edge's setup window (a
  // trst_n edge the specification forbids while tck runs) leaves the pointer
  // at the old or the new value, never split. The binary form is decoded.
  reg [PTR_WIDTH-1:0] wr_gray_reg;
  reg [PTR_WIDTH-1:0] wr_gray_next;
  reg [PTR_WIDTH-1:0] wr_bin;
  reg [PTR_WIDTH-1:0] wr_bin_inc;
  reg [PTR_WIDTH-1:0] wr_gray_flip;
  wire [PTR_WIDTH-1:0] rd_gray_synced;

  // Read side (clk_sys), reset synchronously by rst_sys.
  reg [PTR_WIDTH-1:0] rd_bin_reg;
  reg [PTR_WIDTH-1:0] rd_bin_next;
  reg [PTR_WIDTH-1:0] rd_gray_reg;
  reg [PTR_WIDTH-1:0] rd_gray_next;
  wire [PTR_WIDTH-1:0] wr_gray_synced;

  // A write while full is ignored; the producer is expected to check wr_full.
  wire wr_accept = s_wr_valid & ~wr_full;
  wire rd_accept = m_rd_valid & m_rd_ready;

  always @(posedge clk_sys) begin
    rst_sys_reg <= rst_sys;
  end

  vox_scan_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wr_rst_sync (
      .clk    (tck),
      .rst_in (rst_sys_reg),
      .rst_out(wr_rst)
  );

  // The release takes as many tck edges as the read-pointer synchronizer
  // has stages, so the first write after reset sees a settled read pointer.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < PTR_WIDTH; bit_index = bit_index + 1) begin : g_ptr_sync
      vox_scan_sync_bit #(
          .STAGES(SYNC_STAGES)
      ) u_wr_gray_sync (
          .clk(clk_sys),
          .d  (wr_gray_reg[bit_index]),
          .q  (wr_gray_synced[bit_index])
      );
      vox_scan_sync_bit #(
          .STAGES(SYNC_STAGES)
      ) u_rd_gray_sync (
          .clk(tck),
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

  always @(posedge tck or posedge wr_rst) begin
    if (wr_rst) begin
      wr_gray_reg <= {PTR_WIDTH{1'b0}};
    end else begin
      wr_gray_reg <= wr_gray_next;
    end
  end

  assign wr_full = (wr_gray_reg == (rd_gray_synced ^ GRAY_FULL_MASK));

  always @(*) begin
    rd_bin_next = rd_bin_reg;
    if (rd_accept) begin
      rd_bin_next = rd_bin_reg + PTR_ONE;
    end
    rd_gray_next = rd_bin_next ^ (rd_bin_next >> 1);
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      rd_bin_reg  <= {PTR_WIDTH{1'b0}};
      rd_gray_reg <= {PTR_WIDTH{1'b0}};
    end else begin
      rd_bin_reg  <= rd_bin_next;
      rd_gray_reg <= rd_gray_next;
    end
  end

  // The synchronized write pointer lags the real one, so an entry counts as
  // present only after its write has crossed: it is stable when read. Valid is
  // held low during rst_sys, while the synchronizers still settle.
  assign m_rd_valid = ~rst_sys & (rd_gray_reg != wr_gray_synced);

  vox_scan_regfile #(
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH     (DATA_WIDTH)
  ) u_storage (
      .wclk (tck),
      .we   (wr_accept),
      .waddr(wr_bin[ADDR_WIDTH-1:0]),
      .wdata(s_wr_data),
      .raddr(rd_bin_reg[ADDR_WIDTH-1:0]),
      .rdata(m_rd_data)
  );

endmodule
