// Bundle handshake: moves a WIDTH-bit word from a source clock to a
// destination clock as one unit, by a two-phase request/acknowledge pair of
// toggles. The word stays in the source's data register, unchanged, until the
// destination has acknowledged it.

module vox_bundle_sync #(
    parameter integer WIDTH  = 32,
    parameter integer STAGES = 2
) (
    input  wire             src_clk,
    input  wire             src_rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    input  wire             dst_clk,
    input  wire             dst_rst,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  generate
    if (WIDTH < 1) begin : g_bad_width
      vox_param_error_bundle_sync_width_must_be_positive u_param_error ();
    end
    if (STAGES < 2) begin : g_bad_stages
      vox_param_error_bundle_sync_stages_must_be_at_least_2 u_param_error ();
    end
  endgenerate

  // Power-up order: the request and acknowledge flops and their
  // synchronizers form a loop of unreset flops that may power up with
  // several transitions in flight; only the destination reset drains it.
  // Assert both resets at power-up, hold dst_rst for at least STAGES + 1
  // dst_clk edges, and end src_rst only after STAGES more src_clk edges
  // have sampled it high; later resets of either side keep the loop
  // consistent.

  // ------------------------------------------------------------ source
  // The request toggle and the data register are not reset by src_rst: a
  // word in flight is never withdrawn or changed, so the destination can
  // never take a word that is moving. They are brought to rest through the
  // destination instead, whose reset acknowledges whatever is pending.
  reg              req_reg;
  reg  [WIDTH-1:0] data_reg;
  reg              accept_en_reg;
  wire             ack_synced;
  wire             pending = req_reg ^ ack_synced;

  assign s_ready = accept_en_reg & ~pending;

  // Gated by the reset itself: accept_en_reg holds its power-up value until
  // the first edge that samples src_rst, and a word sent then would carry
  // the source's power-up state.
  wire send = s_valid & s_ready & ~src_rst;

  always @(posedge src_clk) begin
    if (send) begin
      req_reg  <= ~req_reg;
      data_reg <= s_data;
    end
  end

  // Held low under src_rst without a combinational path from the reset net
  // to s_ready.
  always @(posedge src_clk) begin
    if (src_rst) begin
      accept_en_reg <= 1'b0;
    end else begin
      accept_en_reg <= 1'b1;
    end
  end

  // ------------------------------------------------------------ destination
  reg  ack_reg;
  wire req_synced;

  vox_sync_bit #(
      .STAGES(STAGES)
  ) u_req_sync (
      .clk(dst_clk),
      .d  (req_reg),
      .q  (req_synced)
  );

  vox_sync_bit #(
      .STAGES(STAGES)
  ) u_ack_sync (
      .clk(src_clk),
      .d  (ack_reg),
      .q  (ack_synced)
  );

  // Under dst_rst the acknowledge follows the request on every edge: a word
  // pending at the reset, or sent during it, is acknowledged and discarded,
  // and the source is never left waiting.
  always @(posedge dst_clk) begin
    if (dst_rst || (m_valid && m_ready)) begin
      ack_reg <= req_synced;
    end
  end

  // The data register has been stable since before the request toggled, and
  // the request needs STAGES destination edges to arrive.
  assign m_valid = ~dst_rst & (req_synced ^ ack_reg);
  assign m_data  = data_reg;

endmodule
