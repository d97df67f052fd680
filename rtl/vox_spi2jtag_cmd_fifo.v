// Command FIFO, 32 x 32 bits in vox_regfile, with the held-back write: a
// frame's words go into the free places behind the committed ones and become
// visible to the engine only when the frame's commit moves the write pointer.

module vox_spi2jtag_cmd_fifo (
    input  wire        clk_sys,
    input  wire        rst_sys,
    // Held-back write of word spec_index of the open frame
    input  wire        spec_we,
    input  wire [ 4:0] spec_index,
    input  wire [31:0] spec_data,
    // Commit of the frame's words
    input  wire        commit,
    input  wire [ 5:0] commit_words,
    // To the engine
    output wire        m_cmd_valid,
    input  wire        m_cmd_ready,
    output wire [31:0] m_cmd_data,
    // Committed level and free space
    output wire [ 5:0] level,
    output wire [ 5:0] free
);

  `include "vox_spi2jtag_defs.vh"

  localparam [S2J_PTR_WIDTH-1:0] PTR_ONE = 1;

  reg [S2J_PTR_WIDTH-1:0] wr_ptr_reg;
  reg [S2J_PTR_WIDTH-1:0] wr_ptr_next;
  reg [S2J_PTR_WIDTH-1:0] rd_ptr_reg;
  reg [S2J_PTR_WIDTH-1:0] rd_ptr_next;

  wire pop = m_cmd_valid && m_cmd_ready;
  wire [S2J_FIFO_ADDR_WIDTH-1:0] spec_addr = wr_ptr_reg[S2J_FIFO_ADDR_WIDTH-1:0] + spec_index;

  vox_regfile #(
      .DEPTH     (S2J_FIFO_DEPTH),
      .ADDR_WIDTH(S2J_FIFO_ADDR_WIDTH),
      .WIDTH     (S2J_WORD_WIDTH)
  ) u_storage (
      .wclk (clk_sys),
      .we   (spec_we),
      .waddr(spec_addr),
      .wdata(spec_data),
      .raddr(rd_ptr_reg[S2J_FIFO_ADDR_WIDTH-1:0]),
      .rdata(m_cmd_data)
  );

  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    if (commit) begin
      wr_ptr_next = wr_ptr_reg + commit_words;
    end
    if (pop) begin
      rd_ptr_next = rd_ptr_reg + PTR_ONE;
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
  assign free = S2J_FIFO_FULL_LEVEL - level;
  assign m_cmd_valid = level != 6'd0;

endmodule
