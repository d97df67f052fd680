// Bound checker for vox_jtag_master: stream handshakes and reset values, pin
// timing (TCK phases, TMS/TDI/trst_n only at period starts and stable around
// each rise), the TAP-state tracker against a 1149.1 table of the checker's
// own, MOVE paths re-derived by search, no dead cycle where promised, TDO
// sampling and packing invariants, settings held while busy.

module vox_jtag_master_chk (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        s_cmd_valid,
    input logic        s_cmd_ready,
    input logic [31:0] s_cmd_data,
    input logic        m_tdo_valid,
    input logic        m_tdo_ready,
    input logic [31:0] m_tdo_data,
    input logic        m_err_valid,
    input logic        m_err_ready,
    input logic [31:0] m_err_data,
    input logic [ 3:0] status_tap_state,
    input logic        status_idle,
    input logic        status_stalled,
    input logic        tck,
    input logic        tms,
    input logic        tdi,
    input logic        trst_n,
    // Internal nets of the top level.
    input logic        bit_ready,
    input logic        bit_trst_n,
    input logic        tdo_room,
    input logic        period_start,
    input logic        tck_stopped,
    input logic        rise_now,
    input logic        high_end_now,
    // Internal registers of the units, connected by the bind.
    input logic [15:0] half,
    input logic [15:0] sample_dly,
    input logic [ 3:0] plan_state,
    input logic [ 1:0] seq_state,
    input logic [ 1:0] kind,
    input logic        capture,
    input logic        last_bit,
    input logic        word_valid,
    input logic [31:0] word,
    input logic        word_bad,
    input logic        word_is_data,
    input logic        take_cmd,
    input logic        data_valid,
    input logic [ 4:0] data_pos,
    input logic [11:0] data_left,
    input logic [ 3:0] move_target,
    input logic [ 2:0] path_len,
    input logic [ 6:0] path_tms,
    input logic        sample_now,
    input logic        sample_pending,
    input logic        pack_full
);

  // The sequencer's and the command kinds' codes, as in vox_jtag_master_cmd.
  localparam logic [1:0] SEQ_IDLE = 2'd0;
  localparam logic [1:0] SEQ_PLAN = 2'd1;
  localparam logic [1:0] SEQ_RUN = 2'd2;
  localparam logic [1:0] KIND_SHIFT = 2'd1;
  localparam logic [3:0] TLR = 4'hF;

  // The 1149.1 next-state table, written independently of the design's.
  function automatic logic [3:0] tap_step(input logic [3:0] state, input logic tms_bit);
    logic [3:0] on0[16];
    logic [3:0] on1[16];
    // Index: state code. 0 Exit2-DR, 1 Exit1-DR, 2 Shift-DR, 3 Pause-DR,
    // 4 Select-IR, 5 Update-DR, 6 Capture-DR, 7 Select-DR, 8 Exit2-IR,
    // 9 Exit1-IR, A Shift-IR, B Pause-IR, C Run-Test/Idle, D Update-IR,
    // E Capture-IR, F Test-Logic-Reset.
    on0 = '{
        4'h2,
        4'h3,
        4'h2,
        4'h3,
        4'hE,
        4'hC,
        4'h2,
        4'h6,
        4'hA,
        4'hB,
        4'hA,
        4'hB,
        4'hC,
        4'hC,
        4'hA,
        4'hC
    };
    on1 = '{
        4'h5,
        4'h5,
        4'h1,
        4'h0,
        4'hF,
        4'h7,
        4'h1,
        4'h4,
        4'hD,
        4'hD,
        4'h9,
        4'h8,
        4'h7,
        4'h7,
        4'h9,
        4'hF
    };
    return tms_bit ? on1[state] : on0[state];
  endfunction

  // Shortest number of TMS periods from one state to another, by
  // breadth-first search over tap_step.
  function automatic int tap_distance(input logic [3:0] from_state, input logic [3:0] to_state);
    logic [15:0] reached;
    logic [15:0] frontier;
    logic [15:0] next_frontier;
    reached = 16'd0;
    frontier = 16'd0;
    frontier[from_state] = 1'b1;
    for (int steps = 0; steps < 16; steps++) begin
      if (frontier[to_state]) return steps;
      reached = reached | frontier;
      next_frontier = 16'd0;
      for (int s = 0; s < 16; s++) begin
        if (frontier[s]) begin
          next_frontier[tap_step(4'(s), 1'b0)] = 1'b1;
          next_frontier[tap_step(4'(s), 1'b1)] = 1'b1;
        end
      end
      frontier = next_frontier & ~reached;
    end
    return -1;
  endfunction

  function automatic logic [3:0] walk_path(input logic [3:0] from_state, input logic [2:0] len,
                                           input logic [6:0] pattern);
    logic [3:0] state;
    state = from_state;
    for (int i = 0; i < 7; i++) begin
      if (i < int'(len)) state = tap_step(state, pattern[i]);
    end
    return state;
  endfunction

  // Checker-only state, never synthesized.
  bit rst_seen = 1'b0;
  int high_cycles = 0;
  int low_cycles = 0;
  int since_pin_change = 1 << 20;
  int since_rise = 1 << 20;
  // The HALF of the last rise: a setting taken while idle applies from the
  // next period on, so the hold after a rise is that rise's HALF.
  int half_at_rise = 0;
  int since_sample_rise = 0;
  bit tck_prev = 1'b0;
  // Promises armed at a start edge and due at that period's end.
  bit next_cmd_promised = 1'b0;
  bit next_data_promised = 1'b0;

  bit tms_prev = 1'b1;
  bit tdi_prev = 1'b1;
  bit trst_n_prev = 1'b0;
  // The pins changed at the previous edge.
  wire pins_changed = (tms != tms_prev) || (tdi != tdi_prev) || (trst_n != trst_n_prev);
  wire next_word_period_cmd = word_valid && !word_is_data && !word_bad &&
      (word[31:28] == 4'h1 || word[31:28] == 4'h4 || word[31:28] == 4'h5);

  always @(posedge clk_sys) begin
    tck_prev    <= tck;
    tms_prev    <= tms;
    tdi_prev    <= tdi;
    trst_n_prev <= trst_n;
    if (rst_sys) begin
      rst_seen           <= 1'b1;
      high_cycles        <= 0;
      low_cycles         <= 0;
      since_pin_change   <= 0;
      since_rise         <= 1 << 20;
      next_cmd_promised  <= 1'b0;
      next_data_promised <= 1'b0;
    end else begin
      high_cycles <= (tck && !tck_prev) ? 1 : (tck ? high_cycles + 1 : 0);
      low_cycles <= (!tck && tck_prev) ? 1 : (!tck ? low_cycles + 1 : 0);
      since_pin_change <= pins_changed ? 1 : since_pin_change + 1;
      since_rise <= (tck && !tck_prev) ? 1 : since_rise + 1;
      if (tck && !tck_prev) half_at_rise <= int'(half);
      if (rise_now) since_sample_rise <= 1;
      else since_sample_rise <= since_sample_rise + 1;
      // A TMS, RUNTEST or TRST word waiting when a command's last bit starts.
      if (period_start && seq_state == SEQ_RUN && last_bit && next_word_period_cmd) begin
        next_cmd_promised <= 1'b1;
      end else if (high_end_now) begin
        next_cmd_promised <= 1'b0;
      end
      // The next data word waiting when a SHIFT empties its data register.
      if (period_start && seq_state == SEQ_RUN && kind == KIND_SHIFT && !last_bit &&
          data_pos == 5'd31 && word_valid && word_is_data) begin
        next_data_promised <= 1'b1;
      end else if (high_end_now) begin
        next_data_promised <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ resets
  reset_values :
  assert property (@(posedge clk_sys) rst_sys |=> !s_cmd_ready && !m_tdo_valid && !m_err_valid &&
      m_tdo_data == 32'd0 && m_err_data == 32'd0 && !tck && tms && tdi && !trst_n &&
      status_tap_state == TLR && !status_stalled)
  else $error("jtag_master: reset values wrong after rst_sys");

  trst_n_released_after_reset :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) $past(rst_sys) && !rst_sys |=> trst_n)
  else $error("jtag_master: trst_n not released at the first edge after rst_sys");

  // ------------------------------------------------------------ handshakes
  m_tdo_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      m_tdo_valid && !m_tdo_ready |=> m_tdo_valid && $stable(
      m_tdo_data
  ))
  else $error("jtag_master: m_tdo word changed or dropped while not taken");

  m_err_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      m_err_valid && !m_err_ready |=> m_err_valid && $stable(
      m_err_data
  ))
  else $error("jtag_master: m_err record changed or dropped while not taken");

  ready_only_for_room :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      s_cmd_ready |-> !word_valid || (word_is_data ? !data_valid : seq_state == SEQ_IDLE))
  else $error("jtag_master: s_cmd_ready while the input register cannot be emptied");

  // ------------------------------------------------------------ pins
  tck_rises_only_at_rise :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) $rose(
      tck
  ) |-> $past(
      rise_now
  ))
  else $error("jtag_master: tck rose outside the end of a low phase");

  tck_high_exactly_half :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) $fell(
      tck
  ) && !$past(
      rst_sys
  ) |-> high_cycles == int'(half))
  else $error("jtag_master: tck high for %0d cycles, HALF %0d", high_cycles, half);

  tck_low_at_least_half :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) $rose(
      tck
  ) |-> low_cycles >= int'(half))
  else $error("jtag_master: tck low for %0d cycles, HALF %0d", low_cycles, half);

  stopped_means_low :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) tck_stopped |-> !tck)
  else $error("jtag_master: tck high while stopped");

  tms_tdi_change_at_start_only :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      (tms != tms_prev) || (tdi != tdi_prev) |-> $past(
      period_start
  ) || $past(
      rst_sys
  ))
  else $error("jtag_master: tms or tdi changed outside a period start edge");

  pins_change_with_tck_low :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) pins_changed |-> !tck)
  else $error("jtag_master: tms, tdi or trst_n changed with tck high");

  trst_n_change_points :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      trst_n != trst_n_prev |-> $past(
      period_start
  ) || $past(
      high_end_now
  ) || $past(
      rst_sys
  ) || $past(
      tck_stopped
  ))
  else $error("jtag_master: trst_n changed outside a start edge, a high-phase end or reset");

  trst_n_low_only_in_trst :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) $fell(
      trst_n
  ) |-> $past(
      period_start
  ) && !$past(
      bit_trst_n
  ) || $past(
      rst_sys
  ))
  else $error("jtag_master: trst_n fell outside a TRST period");

  setup_before_rise :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) $rose(
      tck
  ) |-> since_pin_change >= int'(half))
  else $error("jtag_master: pins changed %0d cycles before a rise", since_pin_change);

  hold_after_rise :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) pins_changed && !$past(
      rst_sys
  ) |-> since_rise >= half_at_rise)
  else
    $error(
        "jtag_master: pins changed %0d cycles after a rise of HALF %0d", since_rise, half_at_rise
    );

  // ------------------------------------------------------------ TAP state
  tracker_follows_table :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) $rose(
      tck
  ) |-> status_tap_state == ($past(
      trst_n
  ) ? tap_step(
      $past(status_tap_state), $past(tms)
  ) : TLR))
  else
    $error(
        "jtag_master: tracker %h after a rise from %h with tms %b",
        status_tap_state,
        $past(
            status_tap_state
        ),
        $past(
            tms
        )
    );

  tracker_reset_while_trst :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      !trst_n |-> status_tap_state == TLR)
  else $error("jtag_master: tracker not Test-Logic-Reset while trst_n is low");

  tracker_moves_only_at_rise :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) status_tap_state != $past(
      status_tap_state
  ) |-> $rose(
      tck
  ) || !trst_n || $past(
      rst_sys
  ))
  else $error("jtag_master: tracker moved without a rise or trst_n");

  tracker_equals_plan :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      tck_stopped || tck |-> status_tap_state == plan_state)
  else $error("jtag_master: tracker %h differs from plan %h", status_tap_state, plan_state);

  move_path_reaches_target :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      seq_state == SEQ_PLAN |-> walk_path(
      plan_state, path_len, path_tms
  ) == move_target)
  else $error("jtag_master: MOVE path from %h does not reach %h", plan_state, move_target);

  move_path_shortest :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      seq_state == SEQ_PLAN && move_target != TLR |-> int'(path_len) == tap_distance(
      plan_state, move_target
  ))
  else $error("jtag_master: MOVE path from %h to %h is not the shortest", plan_state, move_target);

  move_reset_five_ones :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      seq_state == SEQ_PLAN && move_target == TLR |-> path_len == 3'd5 && path_tms == 7'b0011111)
  else $error("jtag_master: MOVE to Test-Logic-Reset is not five TMS = 1");

  // ------------------------------------------------------------ no dead cycle
  start_at_high_end_when_ready :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      high_end_now && bit_ready |-> period_start)
  else $error("jtag_master: a ready bit did not start at the end of a high phase");

  start_from_stop_when_ready :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      tck_stopped && bit_ready |-> period_start)
  else $error("jtag_master: a ready bit did not start from a stopped TCK");

  next_command_without_stop :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      next_cmd_promised && high_end_now |-> period_start)
  else $error("jtag_master: TCK stopped between back-to-back commands");

  next_data_word_without_stop :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      next_data_promised && high_end_now |-> period_start || (capture && !tdo_room))
  else $error("jtag_master: TCK stopped at a data-word boundary with the word waiting");

  stalled_only_in_run :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      status_stalled |-> seq_state == SEQ_RUN && tck_stopped && !bit_ready)
  else $error("jtag_master: status_stalled outside a waiting RUN");

  // ------------------------------------------------------------ commands
  bad_word_starts_nothing :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      take_cmd && word_bad |-> !period_start)
  else $error("jtag_master: a bad word's decode edge started a period");

  bad_word_record :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      take_cmd && word_bad |=> m_err_valid && m_err_data[27] == 1'b0 &&
      m_err_data[26:20] != 7'd0 && m_err_data[19:0] == {$past(
      word[31:28]
  ), $past(
      word[15:0]
  )})
  else $error("jtag_master: error record does not describe the bad word");

  data_words_only_in_shift :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      data_left != 12'd0 |-> seq_state == SEQ_RUN && kind == KIND_SHIFT)
  else $error("jtag_master: data words expected outside a SHIFT");

  shift_ends_with_its_data :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      period_start && seq_state == SEQ_RUN && kind == KIND_SHIFT && last_bit |->
      data_left == 12'd0)
  else $error("jtag_master: a SHIFT ended with data words still expected");

  // ------------------------------------------------------------ TDO
  no_sample_into_full_pack :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen) sample_now |-> !pack_full)
  else $error("jtag_master: TDO sample with the packing register full");

  no_rise_with_sample_pending :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      rise_now |-> !sample_pending)
  else $error("jtag_master: a rise with the previous sample still pending");

  no_sample_pending_when_stopped :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      tck_stopped |-> !sample_pending)
  else $error("jtag_master: a sample pending while TCK is stopped");

  sample_delay :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      sample_now |-> since_sample_rise == ((sample_dly < half) ? int'(sample_dly) : int'(half)))
  else
    $error(
        "jtag_master: sample %0d cycles after the rise (D %0d, H %0d)",
        since_sample_rise,
        sample_dly,
        half
    );

  // ------------------------------------------------------------ settings
  settings_held_while_busy :
  assert property (@(posedge clk_sys) disable iff (!rst_seen) ($changed(
      half
  ) || $changed(
      sample_dly
  )) |-> $past(
      status_idle
  ) || $past(
      rst_sys
  ))
  else $error("jtag_master: settings changed while busy");

  settings_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys || !rst_seen)
      half >= 16'd4 && sample_dly >= 16'd1)
  else $error("jtag_master: effective HALF %0d or sample delay %0d out of range", half, sample_dly);

endmodule

bind vox_jtag_master vox_jtag_master_chk u_vox_jtag_master_chk (
    .*,
    .half          (u_tck.half_reg),
    .sample_dly    (u_tdo.sample_dly_reg),
    .plan_state    (u_cmd.plan_reg),
    .seq_state     (u_cmd.seq_reg),
    .kind          (u_cmd.kind_reg),
    .capture       (u_cmd.capture_reg),
    .last_bit      (u_cmd.last_reg),
    .word_valid    (u_cmd.word_valid_reg),
    .word          (u_cmd.word_reg),
    .word_bad      (u_cmd.word_bad),
    .word_is_data  (u_cmd.word_is_data),
    .take_cmd      (u_cmd.take_cmd),
    .data_valid    (u_cmd.data_valid_reg),
    .data_pos      (u_cmd.data_pos_reg),
    .data_left     (u_cmd.data_left_reg),
    .move_target   (u_cmd.target_reg),
    .path_len      (u_cmd.path_len),
    .path_tms      (u_cmd.path_tms),
    .sample_now    (u_tdo.sample_now),
    .sample_pending(sample_pending),
    .pack_full     (u_tdo.pack_full_reg)
);
