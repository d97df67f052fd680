// TDO FIFO, 32 x 32 bits in vox_regfile: the engine writes while it is not
// full; a read frame only looks ahead of the committed read pointer, and the
// pointer moves only by an acknowledged pop.

module vox_spi2jtag_tdo_fifo (
    input  wire        clk_sys,
    input  wire        rst_sys,
    // From the engine
    input  wire        s_tdo_valid,
    output wire        s_tdo_ready,
    input  wire [31:0] s_tdo_data,
    // Look-ahead read at the committed read pointer + read_offset
    input  wire [ 4:0] read_offset,
    output wire [31:0] read_data,
    // Acknowledged pop
    input  wire        pop,
    input  wire [ 5:0] pop_words,
    output wire [ 5:0] level
);

  `include "vox_spi2jtag_defs.vh"

  localparam [S2J_PTR_WIDTH-1:0] PTR_ONE = 1;

  reg [S2J_PTR_WIDTH-1:0] wr_ptr_reg;
  reg [S2J_PTR_WIDTH-1:0] wr_ptr_next;
  reg [S2J_PTR_WIDTH-1:0] rd_ptr_reg;
  reg [S2J_PTR_WIDTH-1:0] rd_ptr_next;

  wire push = s_tdo_valid && s_tdo_ready;
  wire [S2J_FIFO_ADDR_WIDTH-1:0] read_addr = rd_ptr_reg[S2J_FIFO_ADDR_WIDTH-1:0] + read_offset;

  vox_regfile #(
      .DEPTH     (S2J_FIFO_DEPTH),
      .ADDR_WIDTH(S2J_FIFO_ADDR_WIDTH),
      .WIDTH     (S2J_WORD_WIDTH)
  ) u_storage (
      .wclk (clk_sys),
      .we   (push),
      .waddr(wr_ptr_reg[S2J_FIFO_ADDR_WIDTH-1:0]),
      .wdata(s_tdo_data),
      .raddr(read_addr),
      .rdata(read_data)
  );

  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    if (push) begin
      wr_ptr_next = wr_ptr_reg + PTR_ONE;
    end
    if (pop) begin
      rd_ptr_next = rd_ptr_reg + pop_words;
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      wr_ptr_reg <= {S2J_PTR_WIDTH{1'b0}};
      rd_ptr_reg <= {S2J_PTR_WIDTH{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
    end
  end

  assign level = wr_ptr_reg - rd_ptr_reg;
  // A full FIFO holds the engine's TDO word, which stops TCK for room.
  assign s_tdo_ready = level != S2J_FIFO_FULL_LEVEL;

endmodule
