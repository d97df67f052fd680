// Glitch-free switch between two clocks that completes with either clock
// stopped: a clk_ref sequencer grants a side only after the other side's
// enable stages were seen off; each enable changes on its own clock's
// falling edge, or by a clk_ref flop once that clock has not moved for
// STOP_CYCLES cycles. See doc/vox_lbist.rst (Clock switch).

module vox_clk_mux #(
    parameter integer STOP_CYCLES = 16
) (
    input  wire clk_ref,
    input  wire rst_ref,
    input  wire clk0,
    input  wire clk1,
    input  wire sel,
    output wire clk_out,
    output wire sel_done
);

  localparam integer SYNC_STAGES = 2;
  localparam integer MIN_STOP_CYCLES = 4;
  localparam integer MAX_STOP_CYCLES = 255;
  localparam integer COUNT_WIDTH = 8;
  localparam integer STOP_LAST_INT = STOP_CYCLES - 1;
  localparam [COUNT_WIDTH-1:0] STOP_LAST = STOP_LAST_INT[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] COUNT_MAX = {COUNT_WIDTH{1'b1}};
  // A side counts as off after this many clk_ref edges in a row that see
  // both its enable stages low with its grant and force low: more than the
  // synchronizer's latency, so a stage still set by the old grant is seen.
  localparam integer OFF_WIDTH = 3;
  localparam [OFF_WIDTH-1:0] OFF_SAMPLES = 3'd4;

  generate
    if (STOP_CYCLES < MIN_STOP_CYCLES || STOP_CYCLES > MAX_STOP_CYCLES) begin : g_bad_stop
      vox_param_error_clk_mux_stop_cycles_must_be_4_to_255 u_param_error ();
    end
  endgenerate

  // ------------------------------------------------------------ clk_ref side
  wire seen0;
  wire seen1;
  wire s1_seen0;
  wire s1_seen1;
  wire en_seen0;
  wire en_seen1;
  reg  s1_0_reg;
  reg  en0_reg;
  reg  s1_1_reg;
  reg  en1_reg;

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_seen0 (
      .clk(clk_ref),
      .d  (clk0),
      .q  (seen0)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_seen1 (
      .clk(clk_ref),
      .d  (clk1),
      .q  (seen1)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_s1_seen0 (
      .clk(clk_ref),
      .d  (s1_0_reg),
      .q  (s1_seen0)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_s1_seen1 (
      .clk(clk_ref),
      .d  (s1_1_reg),
      .q  (s1_seen1)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_en_seen0 (
      .clk(clk_ref),
      .d  (en0_reg),
      .q  (en_seen0)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_en_seen1 (
      .clk(clk_ref),
      .d  (en1_reg),
      .q  (en_seen1)
  );

  reg last0_reg;
  reg last1_reg;
  reg [COUNT_WIDTH-1:0] still0_reg;
  reg [COUNT_WIDTH-1:0] still1_reg;
  reg stopped0_reg;
  reg stopped1_reg;
  reg [OFF_WIDTH-1:0] off_count0_reg;
  reg [OFF_WIDTH-1:0] off_count1_reg;
  reg grant0_reg;
  reg grant1_reg;
  reg kill0_reg;
  reg kill1_reg;
  reg force0_reg;
  reg force1_reg;
  reg sel_done_reg;

  wire want0 = !sel;
  wire want1 = sel;
  wire off0 = (off_count0_reg == OFF_SAMPLES);
  wire off1 = (off_count1_reg == OFF_SAMPLES);
  wire on0 = grant0_reg && (en_seen0 || force0_reg);
  wire on1 = grant1_reg && (en_seen1 || force1_reg);
  wire quiet0 = !s1_seen0 && !en_seen0 && !grant0_reg && !force0_reg;
  wire quiet1 = !s1_seen1 && !en_seen1 && !grant1_reg && !force1_reg;

  // A clock counts as stopped once its synchronized level has not changed
  // for STOP_CYCLES edges; any change restarts the count at once.
  wire changed0 = (seen0 != last0_reg);
  wire changed1 = (seen1 != last1_reg);
  wire [COUNT_WIDTH-1:0] still0_next = changed0 ? {COUNT_WIDTH{1'b0}} :
      (still0_reg == COUNT_MAX) ? still0_reg : still0_reg + 1'b1;
  wire [COUNT_WIDTH-1:0] still1_next = changed1 ? {COUNT_WIDTH{1'b0}} :
      (still1_reg == COUNT_MAX) ? still1_reg : still1_reg + 1'b1;
  wire [  OFF_WIDTH-1:0] off_count0_next = !quiet0 ? {OFF_WIDTH{1'b0}} :
      off0 ? off_count0_reg : off_count0_reg + 1'b1;
  wire [  OFF_WIDTH-1:0] off_count1_next = !quiet1 ? {OFF_WIDTH{1'b0}} :
      off1 ? off_count1_reg : off_count1_reg + 1'b1;

  always @(posedge clk_ref) begin
    if (rst_ref) begin
      last0_reg      <= 1'b0;
      last1_reg      <= 1'b0;
      still0_reg     <= {COUNT_WIDTH{1'b0}};
      still1_reg     <= {COUNT_WIDTH{1'b0}};
      stopped0_reg   <= 1'b0;
      stopped1_reg   <= 1'b0;
      off_count0_reg <= {OFF_WIDTH{1'b0}};
      off_count1_reg <= {OFF_WIDTH{1'b0}};
      grant0_reg     <= 1'b0;
      grant1_reg     <= 1'b0;
      kill0_reg      <= 1'b0;
      kill1_reg      <= 1'b0;
      force0_reg     <= 1'b0;
      force1_reg     <= 1'b0;
      sel_done_reg   <= 1'b0;
    end else begin
      last0_reg <= seen0;
      last1_reg <= seen1;
      still0_reg <= still0_next;
      still1_reg <= still1_next;
      stopped0_reg <= !changed0 && (still0_reg >= STOP_LAST);
      stopped1_reg <= !changed1 && (still1_reg >= STOP_LAST);
      off_count0_reg <= off_count0_next;
      off_count1_reg <= off_count1_next;
      // Break before make: a side is granted only once the other is off.
      grant0_reg <= want0 && (grant0_reg || off1);
      grant1_reg <= want1 && (grant1_reg || off0);
      // A side not wanted whose clock has no falling edge is cleared here.
      kill0_reg <= !want0 && stopped0_reg;
      kill1_reg <= !want1 && stopped1_reg;
      // A granted side whose clock is stopped is turned on here. A forced
      // side stays forced until its falling-edge enable is seen on (its
      // clock runs again; the enable then turns it off at a falling edge if
      // the side is no longer wanted) or, no longer wanted, its clock is
      // seen stopped: a clk_ref flop never cuts a running clock's phase.
      force0_reg     <= force0_reg ? !(en_seen0 || (!want0 && stopped0_reg)) :
          (want0 && grant0_reg && stopped0_reg && !en_seen0);
      force1_reg     <= force1_reg ? !(en_seen1 || (!want1 && stopped1_reg)) :
          (want1 && grant1_reg && stopped1_reg && !en_seen1);
      sel_done_reg <= sel ? (on1 && off0) : (on0 && off1);
    end
  end

  // ------------------------------------------------------------ clock sides
  // Each side's two falling-edge flops synchronize its grant (or its force,
  // so that a forced side hands over to them before it turns off); the other
  // side's effective enable, sampled there too, blocks a turn-on a second
  // time (a sample caught between two flops' changes can only delay it).
  wire en_eff0 = en0_reg || force0_reg;
  wire en_eff1 = en1_reg || force1_reg;

  always @(negedge clk0 or posedge kill0_reg) begin
    if (kill0_reg) begin
      s1_0_reg <= 1'b0;
      en0_reg  <= 1'b0;
    end else begin
      s1_0_reg <= (grant0_reg || force0_reg) && !en_eff1;
      en0_reg  <= s1_0_reg;
    end
  end

  always @(negedge clk1 or posedge kill1_reg) begin
    if (kill1_reg) begin
      s1_1_reg <= 1'b0;
      en1_reg  <= 1'b0;
    end else begin
      s1_1_reg <= (grant1_reg || force1_reg) && !en_eff0;
      en1_reg  <= s1_1_reg;
    end
  end

  assign clk_out  = (clk0 && en_eff0) || (clk1 && en_eff1);
  assign sel_done = sel_done_reg;

endmodule
