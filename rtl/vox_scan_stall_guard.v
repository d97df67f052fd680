// Stall guard: watches TCK activity while EXTEST owns the pins and forces the
// configured safe set when TCK stops for the active threshold. Also holds the
// pending TRIP and RELEASE records for evt_arb and shows its state, the owned
// level and the stall counter to cfg_ctrl for the STATUS and count READs.

module vox_scan_stall_guard (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire        tck_activity,
    input  wire        instr_extest,
    input  wire        tap_tlr,
    input  wire [19:0] stall_threshold,
    output wire        guard_override,
    output wire        guard_tripped,
    output wire        cfg_lock,
    output wire [ 1:0] guard_state,
    output wire        guard_owned,
    output wire [19:0] stall_count,
    output wire        m_rec_valid,
    input  wire        m_rec_ready,
    output wire [31:0] m_rec_data
);

  `include "vox_scan_defs.vh"

  localparam integer SYNC_STAGES = 2;
  localparam [STALL_COUNT_WIDTH-1:0] STALL_COUNT_MAX = {STALL_COUNT_WIDTH{1'b1}};
  localparam [EVT_TAG_MSB-EVT_TAG_LSB:0] GUARD_REC_TAG = 0;
  localparam [EVT_VALUE_MSB-EVT_VALUE_LSB:0] RELEASE_VALUE = 0;

  // ------------------------------------------------------------ crossings
  // The three TCK-domain flops arrive through level synchronizers that sample
  // through rst_sys, so the owned level is settled when the guard decides at
  // reset release.
  wire activity_sync;
  wire extest_sync;
  wire tlr_sync;

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_sync_activity (
      .clk(clk_sys),
      .d  (tck_activity),
      .q  (activity_sync)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_sync_extest (
      .clk(clk_sys),
      .d  (instr_extest),
      .q  (extest_sync)
  );

  vox_sync_bit #(
      .STAGES(SYNC_STAGES)
  ) u_sync_tlr (
      .clk(clk_sys),
      .d  (tap_tlr),
      .q  (tlr_sync)
  );

  // Change detector on the synchronized toggle. It tracks the synchronizer
  // output on every edge, rst_sys included, so the level it holds at reset
  // release is the settled one and no false pulse follows the release.
  reg activity_prev_reg;

  always @(posedge clk_sys) begin
    activity_prev_reg <= activity_sync;
  end

  wire                         activity_pulse = activity_sync ^ activity_prev_reg;
  wire                         owned = extest_sync & ~tlr_sync;

  // ------------------------------------------------------------ stall counter
  // Counts clk_sys cycles since the last activity pulse in every state. The
  // reload value absorbs the synchronizer and the pulse stage, so the trip
  // lands at the threshold plus at most four cycles after the last tck edge.
  reg  [STALL_COUNT_WIDTH-1:0] stall_count_reg;
  reg  [STALL_COUNT_WIDTH-1:0] stall_count_next;
  reg                          expired_reg;
  wire                         expired_next;

  always @* begin
    if (activity_pulse) begin
      stall_count_next = STALL_RELOAD_VALUE;
    end else if (stall_count_reg != STALL_COUNT_MAX) begin
      stall_count_next = stall_count_reg + 1'b1;
    end else begin
      stall_count_next = stall_count_reg;
    end
  end

  // Registered compare keeps the 20-bit compare off the FSM path; a pulse in
  // the same cycle means TCK is alive, so it blocks the flag.
  assign expired_next = (stall_count_reg >= stall_threshold) && !activity_pulse;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      stall_count_reg <= STALL_RELOAD_VALUE;
      expired_reg     <= 1'b0;
    end else begin
      stall_count_reg <= stall_count_next;
      expired_reg     <= expired_next;
    end
  end

  // ------------------------------------------------------------ guard FSM
  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg       trip_event;
  reg       trip_by_reset;
  reg       release_event;

  // The owned level is checked before the expiry in ARMED: once the pins are
  // back with the core the guard has nothing left to protect, and tripping
  // then would force the safe set onto core-owned pins.
  always @* begin
    state_next    = state_reg;
    trip_event    = 1'b0;
    trip_by_reset = 1'b0;
    release_event = 1'b0;
    case (state_reg)
      GUARD_INIT: begin
        // A clk_sys reset is treated as a stall: the guard cannot vouch for
        // TCK across its own reset.
        if (owned) begin
          state_next    = GUARD_TRIPPED;
          trip_event    = 1'b1;
          trip_by_reset = 1'b1;
        end else begin
          state_next = GUARD_IDLE;
        end
      end
      GUARD_IDLE: begin
        if (owned) begin
          state_next = GUARD_ARMED;
        end
      end
      GUARD_ARMED: begin
        if (!owned) begin
          state_next = GUARD_IDLE;
        end else if (expired_reg) begin
          state_next = GUARD_TRIPPED;
          trip_event = 1'b1;
        end
      end
      default: begin
        // TRIPPED: only Test-Logic-Reset releases the pins, whatever
        // instruction is loaded meanwhile and whether TCK resumes.
        if (tlr_sync) begin
          state_next    = GUARD_IDLE;
          release_event = 1'b1;
        end
      end
    endcase
  end

  reg guard_override_reg;
  reg guard_tripped_reg;

  // Override and status are loaded from the next state so the pads move on
  // the edge that enters TRIPPED. Under rst_sys the override follows the
  // owned level, so test-owned pins stay safe through a clk_sys reset.
  always @(posedge clk_sys) begin
    if (rst_sys) begin
      state_reg          <= GUARD_INIT;
      guard_override_reg <= owned;
      guard_tripped_reg  <= 1'b0;
    end else begin
      state_reg          <= state_next;
      guard_override_reg <= (state_next == GUARD_TRIPPED);
      guard_tripped_reg  <= (state_next == GUARD_TRIPPED);
    end
  end

  assign guard_override = guard_override_reg;
  assign guard_tripped  = guard_tripped_reg;
  assign cfg_lock       = owned | (state_reg != GUARD_IDLE);
  assign guard_state    = state_reg;
  assign guard_owned    = owned;
  assign stall_count    = stall_count_reg;

  // ------------------------------------------------------------ records
  // One slot per record type and an order bit; the older occupied slot is
  // offered first. A record whose slot is still full is dropped and the
  // sticky lost flag goes to the next record that enters a slot.
  reg  trip_valid_reg;
  reg  trip_by_reset_reg;
  reg  trip_lost_reg;
  reg  release_valid_reg;
  reg  release_lost_reg;
  reg  release_older_reg;
  reg  lost_pending_reg;

  wire offer_trip = trip_valid_reg && (!release_valid_reg || !release_older_reg);
  wire rec_handshake = m_rec_valid && m_rec_ready;
  wire trip_pop = rec_handshake && offer_trip;
  wire release_pop = rec_handshake && !offer_trip;

  // A slot that is handed over in this cycle is free for a new record.
  wire trip_push = trip_event && (!trip_valid_reg || trip_pop);
  wire trip_drop = trip_event && !trip_push;
  wire release_push = release_event && (!release_valid_reg || release_pop);
  wire release_drop = release_event && !release_push;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      trip_valid_reg    <= 1'b0;
      trip_by_reset_reg <= 1'b0;
      trip_lost_reg     <= 1'b0;
      release_valid_reg <= 1'b0;
      release_lost_reg  <= 1'b0;
      release_older_reg <= 1'b0;
      lost_pending_reg  <= 1'b0;
    end else begin
      if (trip_push) begin
        trip_valid_reg    <= 1'b1;
        trip_by_reset_reg <= trip_by_reset;
        trip_lost_reg     <= lost_pending_reg;
      end else if (trip_pop) begin
        trip_valid_reg <= 1'b0;
      end

      if (release_push) begin
        release_valid_reg <= 1'b1;
        release_lost_reg  <= lost_pending_reg;
      end else if (release_pop) begin
        release_valid_reg <= 1'b0;
      end

      // The order bit only matters while both slots are occupied: the slot
      // that stays occupied across a push is the older one.
      if (release_push && trip_valid_reg && !trip_pop) begin
        release_older_reg <= 1'b0;
      end else if (trip_push && release_valid_reg && !release_pop) begin
        release_older_reg <= 1'b1;
      end

      if (trip_push || release_push) begin
        lost_pending_reg <= 1'b0;
      end else if (trip_drop || release_drop) begin
        lost_pending_reg <= 1'b1;
      end
    end
  end

  wire [EVT_VALUE_MSB-EVT_VALUE_LSB:0] trip_value =
      trip_by_reset_reg ? TRIP_CAUSE_SYSTEM_RESET : TRIP_CAUSE_STALL;
  wire [31:0] trip_record = {EVT_TRIP, trip_lost_reg, GUARD_REC_TAG, trip_value};
  wire [31:0] release_record = {EVT_RELEASE, release_lost_reg, GUARD_REC_TAG, RELEASE_VALUE};

  assign m_rec_valid = trip_valid_reg | release_valid_reg;
  assign m_rec_data  = offer_trip ? trip_record : release_record;

endmodule
