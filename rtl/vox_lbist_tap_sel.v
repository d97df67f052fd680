// vox_lbist TAP selector: gives the target's TAP to the engine while the
// sequencer runs and back to the external pins only from Test-Logic-Reset.
// TCK through vox_clk_mux; TMS/TDI switched while the target's TCK is the
// engine's, stopped low; trst_n switched while both trst_n are high.

module vox_lbist_tap_sel #(
    parameter integer CLK_STOP_CYCLES = 16
) (
    input  wire clk_sys,
    input  wire rst_sys,
    // Sequencer
    input  wire own_req,
    output wire granted,
    output wire released,
    output wire not_ext,
    // Engine pins
    input  wire eng_tck,
    input  wire eng_tms,
    input  wire eng_tdi,
    input  wire eng_trst_n,
    // External TAP pins
    input  wire ext_tck,
    input  wire ext_tms,
    input  wire ext_tdi,
    input  wire ext_trst_n,
    output wire ext_tdo,
    output wire ext_tdo_oe,
    // Target TAP pins
    output wire tgt_tck,
    output wire tgt_tms,
    output wire tgt_tdi,
    output wire tgt_trst_n,
    input  wire tgt_tdo,
    input  wire tgt_tdo_oe
);

  localparam integer SYNC_STAGES = 2;

  localparam [2:0] SEL_EXT = 3'd0;
  localparam [2:0] SEL_T_CLK = 3'd1;
  localparam [2:0] SEL_T_PINS = 3'd2;
  localparam [2:0] SEL_T_TRST = 3'd3;
  localparam [2:0] SEL_OWNED = 3'd4;
  localparam [2:0] SEL_G_TRST = 3'd5;
  localparam [2:0] SEL_G_PINS = 3'd6;
  localparam [2:0] SEL_G_CLK = 3'd7;

  reg  [2:0] state_reg;
  reg        clk_sel_reg;
  reg        clk_sel_last_reg;
  reg        owned_reg;
  reg        trst_sel_reg;
  reg        ignore_reg;
  reg        rst_hold_reg;
  reg        ext_trst_last_reg;
  wire       clk_sel_done;
  wire       ext_trst_seen;

  vox_clk_mux #(
      .STOP_CYCLES(CLK_STOP_CYCLES)
  ) u_clk_mux (
      .clk_ref (clk_sys),
      .rst_ref (rst_sys),
      .clk0    (ext_tck),
      .clk1    (eng_tck),
      .sel     (clk_sel_reg),
      .clk_out (tgt_tck),
      .sel_done(clk_sel_done)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_ext_trst_sync (
      .clk(clk_sys),
      .d  (ext_trst_n),
      .q  (ext_trst_seen)
  );

  // sel_done belongs to the select of the edge before: one cycle after a
  // change it may still report the old side.
  wire switch_done = clk_sel_done && (clk_sel_last_reg == clk_sel_reg);
  // Both trst_n high: the engine's flop and the external pin seen high at
  // two edges in a row.
  wire both_trst_high = eng_trst_n && ext_trst_seen && ext_trst_last_reg;

  reg [2:0] state_next;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      // A switch starts only once the last one completed (after rst_sys too).
      SEL_EXT: if (own_req && switch_done) state_next = SEL_T_CLK;
      SEL_T_CLK: if (switch_done) state_next = SEL_T_PINS;
      SEL_T_PINS: state_next = SEL_T_TRST;
      SEL_T_TRST: if (both_trst_high) state_next = SEL_OWNED;
      SEL_OWNED: if (!own_req) state_next = SEL_G_TRST;
      SEL_G_TRST: if (both_trst_high) state_next = SEL_G_PINS;
      SEL_G_PINS: state_next = SEL_G_CLK;
      default: if (switch_done) state_next = SEL_EXT;
    endcase
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      state_reg         <= SEL_EXT;
      clk_sel_reg       <= 1'b0;
      clk_sel_last_reg  <= 1'b0;
      owned_reg         <= 1'b0;
      trst_sel_reg      <= 1'b0;
      ignore_reg        <= 1'b0;
      rst_hold_reg      <= 1'b1;
      ext_trst_last_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      clk_sel_last_reg <= clk_sel_reg;
      rst_hold_reg <= 1'b0;
      ext_trst_last_reg <= ext_trst_seen;
      clk_sel_reg <= (state_next != SEL_EXT) && (state_next != SEL_G_CLK);
      owned_reg         <= (state_next == SEL_T_PINS) || (state_next == SEL_T_TRST) ||
          (state_next == SEL_OWNED) || (state_next == SEL_G_TRST);
      trst_sel_reg <= (state_next == SEL_OWNED) || (state_next == SEL_G_TRST);
      ignore_reg <= (state_next != SEL_EXT);
    end
  end

  assign granted    = (state_reg == SEL_OWNED);
  assign released   = (state_reg == SEL_EXT);
  assign not_ext    = ignore_reg;
  assign tgt_tms    = owned_reg ? eng_tms : ext_tms;
  assign tgt_tdi    = owned_reg ? eng_tdi : ext_tdi;
  assign tgt_trst_n = (trst_sel_reg ? eng_trst_n : ext_trst_n) && !rst_hold_reg;
  assign ext_tdo    = tgt_tdo;
  assign ext_tdo_oe = tgt_tdo_oe && !ignore_reg;

endmodule
