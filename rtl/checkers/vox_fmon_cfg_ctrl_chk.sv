// Bound checker for vox_fmon_cfg_ctrl: the active set is always legal and
// changes only whole on a COMMIT send, one command at a time on the command
// bundle, a due resync before user commands and the COMMIT acknowledge, both
// from the checker's own record of the bundle, the record register never
// overwritten, the self-test count in STATUS, and the stream rules.

module vox_fmon_cfg_ctrl_chk #(
    parameter int WINDOW = 250,
    parameter int LOW_LIMIT = 3800,
    parameter int HIGH_LIMIT = 4200,
    parameter int RESP_TIMEOUT = 16,
    parameter int SYS_PER_REF = 16,
    parameter int SELFTEST_PERIOD = 0
) (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        s_cfg_valid,
    input logic        s_cfg_ready,
    input logic [31:0] s_cfg_data,
    input logic        m_cmd_valid,
    input logic        m_cmd_ready,
    input logic [73:0] m_cmd_data,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [31:0] m_rec_data,
    input logic        word_valid,
    input logic        word_apply,
    input logic        word_makes_record,
    input logic        commit_send,
    input logic        user_send,
    input logic        resync_send,
    input logic        commit_complete,
    input logic        commit_inflight_reg,
    input logic        resync_pending_reg,
    input logic        stale_synced,
    input logic        commit_ack_valid,
    input logic        commit_ack_ready,
    input logic [19:0] shadow_low_reg,
    input logic [19:0] shadow_high_reg,
    input logic [15:0] shadow_window_reg,
    input logic [19:0] active_low_reg,
    input logic [19:0] active_high_reg,
    input logic [15:0] active_window_reg,
    input logic [15:0] shadow_period_reg,
    input logic [15:0] active_period_reg,
    input logic [ 7:0] selftest_gray_synced,
    input logic [ 7:0] selftest_count_bin
);

  `include "vox_fmon_defs.vh"

  localparam int WindowMaxByCount = (COUNT_MAX_INT - 1) / SYS_PER_REF;
  localparam int WindowMax = WindowMaxByCount < 65535 ? WindowMaxByCount : 65535;

  // rst_sys at the previous edge (1 until the first edge, so that the
  // properties that need a settled state wait), and one edge of history.
  logic rst_prev = 1'b1;
  logic history_ok = 1'b0;

  always @(posedge clk_sys) begin
    rst_prev   <= rst_sys;
    history_ok <= 1'b1;
  end

  wire [3:0] rec_type = m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB];

  // ------------------------------------------------------------ settings
  a_active_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys || rst_prev)
      active_low_reg >= 1 && active_low_reg < active_high_reg && active_high_reg < COUNT_MAX &&
      int'(active_window_reg) >= RESP_TIMEOUT + WINDOW_MARGIN && int'(active_window_reg) <= WindowMax)
  else
    $error(
        "cfg_ctrl: active set %0d/%0d/%0d illegal",
        active_low_reg,
        active_high_reg,
        active_window_reg
    );

  a_reset_set :
  assert property (@(posedge clk_sys) rst_sys |=>
      int'(active_low_reg) == LOW_LIMIT && int'(active_high_reg) == HIGH_LIMIT &&
      int'(active_window_reg) == WINDOW && int'(shadow_low_reg) == LOW_LIMIT &&
      int'(shadow_high_reg) == HIGH_LIMIT && int'(shadow_window_reg) == WINDOW &&
      int'(shadow_period_reg) == SELFTEST_PERIOD && int'(active_period_reg) == SELFTEST_PERIOD &&
      resync_pending_reg && !commit_inflight_reg)
  else $error("cfg_ctrl: sets after rst_sys are not the parameter set");

  a_active_changes_on_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys || rst_prev) !($stable(
      active_low_reg
  ) && $stable(
      active_high_reg
  ) && $stable(
      active_window_reg
  ) && $stable(
      active_period_reg
  )) |-> $past(
      user_send && commit_send
  ))
  else $error("cfg_ctrl: active set changed without a COMMIT");

  a_commit_copies_shadow :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      user_send && commit_send |=> active_low_reg == $past(
      shadow_low_reg
  ) && active_high_reg == $past(
      shadow_high_reg
  ) && active_window_reg == $past(
      shadow_window_reg
  ) && active_period_reg == $past(
      shadow_period_reg
  ))
  else $error("cfg_ctrl: COMMIT did not copy the whole shadow");

  // The command word carries the set it names: the shadow for a COMMIT, the
  // active set otherwise, SELFTEST_PERIOD included.
  a_sent_period :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_cmd_valid |-> m_cmd_data[CMD_PERIOD_LSB+:16] == (user_send && commit_send ?
      shadow_period_reg : active_period_reg))
  else $error("cfg_ctrl: command word carries SELFTEST_PERIOD %0d", m_cmd_data[CMD_PERIOD_LSB+:16]);

  // STATUS shows the synchronized Gray self-test count in binary.
  a_selftest_count_decoded :
  assert property (@(posedge clk_sys) (selftest_count_bin ^ (selftest_count_bin >> 1)) ==
      selftest_gray_synced)
  else
    $error(
        "cfg_ctrl: self-test count %0d is not the Gray %h", selftest_count_bin, selftest_gray_synced
    );

  a_sent_set_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_cmd_valid && m_cmd_data[CMD_CODE_LSB+:2] == CMD_SETTINGS |->
      m_cmd_data[CMD_LOW_LSB+:20] >= 1 &&
      m_cmd_data[CMD_LOW_LSB+:20] < m_cmd_data[CMD_HIGH_LSB+:20] &&
      m_cmd_data[CMD_HIGH_LSB+:20] < COUNT_MAX &&
      int'(m_cmd_data[CMD_WINDOW_LSB+:16]) >= RESP_TIMEOUT + WINDOW_MARGIN)
  else $error("cfg_ctrl: illegal settings %h offered", m_cmd_data);

  a_command_code_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_cmd_valid |-> m_cmd_data[CMD_CODE_LSB+:2] != 2'd3)
  else $error("cfg_ctrl: command code 3 offered");

  // ------------------------------------------------------------ commands
  a_one_command_at_a_time :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      commit_inflight_reg |-> !user_send && !resync_send)
  else $error("cfg_ctrl: command sent while a COMMIT is in flight");

  a_resync_before_user :
  assert property (@(posedge clk_sys) disable iff (rst_sys) resync_pending_reg |-> !user_send)
  else $error("cfg_ctrl: user command sent while a resync is pending");

  // The checker's own record of the command bundle. A send is a handshake on
  // m_cmd; a user command is sent in the cycle its strobe applies it, and a
  // settings word sent otherwise is a resync. The bundle's s_ready is low from
  // the edge after a send until the word is delivered or dropped, so a command
  // is in flight from the edge after its send until the first cycle with
  // m_cmd_ready high, which ends it.
  wire  cmd_send = m_cmd_valid && m_cmd_ready;
  wire  cmd_is_settings = m_cmd_data[CMD_CODE_LSB+:2] == CMD_SETTINGS;
  wire  send_is_user_commit = user_send && cmd_is_settings;
  wire  send_is_resync = cmd_send && !user_send && cmd_is_settings;

  logic sent_open_reg = 1'b0;  // a command sent and its end not yet seen
  logic sent_resync_reg = 1'b0;  // that command is a resync
  logic sent_commit_reg = 1'b0;  // that command is a user COMMIT
  logic ack_due_reg = 1'b0;  // an ended COMMIT whose acknowledge is not yet taken

  wire  cmd_in_flight = sent_open_reg && !m_cmd_ready;
  wire  resync_in_flight = cmd_in_flight && sent_resync_reg;
  wire  commit_ended = sent_open_reg && sent_commit_reg && m_cmd_ready;
  wire  ack_expected = commit_ended || ack_due_reg;
  wire  ack_handshake = commit_ack_valid && commit_ack_ready;
  // Due: the settings are stale as cfg_ctrl sees them and no resync is in
  // flight; a dropped resync is due again from the cycle it ends.
  wire  resync_due_ref = stale_synced && !resync_in_flight;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      // cfg_ctrl leaves rst_sys with no command in flight.
      sent_open_reg   <= 1'b0;
      sent_resync_reg <= 1'b0;
      sent_commit_reg <= 1'b0;
      ack_due_reg     <= 1'b0;
    end else begin
      if (cmd_send) begin
        sent_open_reg   <= 1'b1;
        sent_resync_reg <= send_is_resync;
        sent_commit_reg <= send_is_user_commit;
      end else if (m_cmd_ready) begin
        sent_open_reg <= 1'b0;
      end
      ack_due_reg <= ack_expected && !ack_handshake;
    end
  end

  // The reference's premises: a user command is offered only in a cycle the
  // bundle takes it, the bundle is busy after a send, every other word sent
  // is a settings word, and the unit's resync is the stream's.
  a_user_send_taken :
  assert property (@(posedge clk_sys) disable iff (rst_sys) user_send |-> cmd_send)
  else $error("cfg_ctrl: user command applied without a handshake on m_cmd");

  a_ready_low_after_send :
  assert property (@(posedge clk_sys) disable iff (rst_sys) cmd_send |=> !m_cmd_ready)
  else $error("cfg_ctrl: command bundle ready in the cycle after a send");

  a_send_user_or_resync :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      cmd_send |-> user_send || cmd_is_settings)
  else $error("cfg_ctrl: CLEAR or SELFTEST word %h sent without its command", m_cmd_data);

  a_resync_send_is_stream :
  assert property (@(posedge clk_sys) disable iff (rst_sys) resync_send == send_is_resync)
  else
    $error(
        "cfg_ctrl: resync_send %0b, the stream's settings word not a COMMIT %0b",
        resync_send,
        send_is_resync
    );

  // A resync that is due goes first: a stream of user commands cannot
  // starve it.
  a_resync_due_before_user :
  assert property (@(posedge clk_sys) disable iff (rst_sys) resync_due_ref |-> !user_send)
  else
    $error(
        "cfg_ctrl: user command sent while a resync is due (last sent a resync %0b, ready %0b)",
        sent_resync_reg,
        m_cmd_ready
    );

  // A COMMIT's acknowledge rises in the cycle its command ends, holds until
  // it is taken whatever m_cmd_ready does after, and stands for no other.
  a_commit_ack_at_end :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_ended |-> commit_ack_valid)
  else $error("cfg_ctrl: COMMIT ended without its acknowledge");

  a_commit_ack_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys) ack_due_reg |-> commit_ack_valid)
  else $error("cfg_ctrl: COMMIT acknowledge withdrawn before it was taken");

  a_commit_ack_only_ended :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_ack_valid |-> ack_expected)
  else $error("cfg_ctrl: COMMIT acknowledge without an ended COMMIT");

  // The COMMIT record enters at the first edge the record register is free.
  a_commit_record_first_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      ack_expected && !m_rec_valid |=> m_rec_valid && rec_type == EVT_COMMIT)
  else $error("cfg_ctrl: record register free, the ended COMMIT's record not made");

  a_m_cmd_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_cmd_valid && !m_cmd_ready |=> m_cmd_valid && $stable(
      m_cmd_data
  ))
  else $error("cfg_ctrl: command withdrawn or changed before it was taken");

  a_commit_record_after_send :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      commit_complete |=> m_rec_valid && rec_type == EVT_COMMIT)
  else $error("cfg_ctrl: COMMIT completion without its record");

  // ------------------------------------------------------------ s_cfg
  a_ready_low_in_reset :
  assert property (@(posedge clk_sys) history_ok && rst_sys && rst_prev |-> !s_cfg_ready)
  else $error("cfg_ctrl: s_cfg_ready high under rst_sys");

  a_record_register_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      word_apply && word_makes_record |-> !m_rec_valid && !commit_complete)
  else $error("cfg_ctrl: a config record would overwrite a waiting one");

  a_s_cfg_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      s_cfg_valid && !s_cfg_ready |=> s_cfg_valid && $stable(
      s_cfg_data
  ))
  else $error("cfg_ctrl: s_cfg word withdrawn or changed before it was taken (source rule)");

  // ------------------------------------------------------------ m_rec
  a_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("cfg_ctrl: config record withdrawn or changed before it was taken");

  a_rec_type_is_cfg :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid |-> (rec_type == EVT_COMMIT || rec_type == EVT_CFG_ERROR ||
      rec_type == EVT_READBACK) && !m_rec_data[EVT_LOST_BIT])
  else $error("cfg_ctrl: malformed config record %h", m_rec_data);

  a_rec_low_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !m_rec_valid)
  else $error("cfg_ctrl: m_rec_valid high after a rst_sys edge");

endmodule

bind vox_fmon_cfg_ctrl vox_fmon_cfg_ctrl_chk #(
    .WINDOW         (WINDOW),
    .LOW_LIMIT      (LOW_LIMIT),
    .HIGH_LIMIT     (HIGH_LIMIT),
    .RESP_TIMEOUT   (RESP_TIMEOUT),
    .SYS_PER_REF    (SYS_PER_REF),
    .SELFTEST_PERIOD(SELFTEST_PERIOD)
) u_cfg_ctrl_chk (
    .*,
    // The waiting word and its record rule live in the common front end.
    .word_valid(u_front.word_valid),
    .word_apply(u_front.word_apply),
    .word_makes_record(u_front.word_makes_record),
    .commit_ack_valid(u_front.commit_ack_valid),
    .commit_ack_ready(u_front.commit_ack_ready)
);
