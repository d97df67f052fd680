// Register-file storage: one synchronous write port, one combinational read
// port. The only place a storage array may live; maps to flops at this size.

module vox_regfile #(
    parameter integer DEPTH = 4,
    parameter integer ADDR_WIDTH = 2,
    parameter integer WIDTH = 32
) (
    input  wire                  wclk,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata
);

  // Every address must name an entry: a read beyond DEPTH would be undefined.
  generate
    if (DEPTH != (1 << ADDR_WIDTH)) begin : g_bad_depth
      vox_param_error_regfile_depth_must_be_2_pow_addr_width u_param_error ();
    end
  endgenerate

  // Data storage only: entries are written before the read side may see them.
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];

  always @(posedge wclk) begin
    if (we) begin
      mem_reg[waddr] <= wdata;
    end
  end

  assign rdata = mem_reg[raddr];

endmodule
