// Bound checker for vox_scan_cfg_ctrl: the active set changes only whole, only
// in a commit cycle and never while locked; READ values and errors, ready
// against the record register, the s_cfg and m_rec stream rules, reset values.

module vox_scan_cfg_ctrl_chk #(
    parameter int N_BIDIR = 16,
    parameter int STALL_CYCLES = 800000,
    parameter logic [N_BIDIR-1:0] RESET_SAFE_O = '0,
    parameter logic [N_BIDIR-1:0] RESET_SAFE_OE = '0
) (
    input logic               clk_sys,
    input logic               rst_sys,
    input logic               s_cfg_valid,
    input logic               s_cfg_ready,
    input logic [       31:0] s_cfg_data,
    input logic               cfg_lock,
    input logic [        1:0] guard_state,
    input logic               guard_owned,
    input logic [       19:0] stall_count,
    input logic [N_BIDIR-1:0] safe_o,
    input logic [N_BIDIR-1:0] safe_oe,
    input logic [       19:0] stall_threshold,
    input logic               m_rec_valid,
    input logic               m_rec_ready,
    input logic [       31:0] m_rec_data,
    input logic               word_valid,
    input logic [       31:0] cfg_word,
    input logic               word_makes_record,
    input logic               commit_fire,
    input logic [N_BIDIR-1:0] shadow_o_reg,
    input logic [N_BIDIR-1:0] shadow_oe_reg,
    input logic [       19:0] shadow_threshold_reg,
    input logic [N_BIDIR-1:0] active_o_next,
    input logic [N_BIDIR-1:0] active_oe_next,
    input logic [       19:0] active_threshold_next,
    input logic               poisoned,
    input logic [       19:0] commit_count
);

  `include "vox_scan_defs.vh"

  localparam logic [19:0] RESET_THRESHOLD = STALL_CYCLES[19:0];

  // Checker-only state: set once at time 0, never synthesized. Properties
  // that look back wait for one edge of history.
  bit history_ok;

  initial history_ok = 1'b0;

  always @(posedge clk_sys) history_ok <= 1'b1;

  wire active_changes = (active_o_next != safe_o) || (active_oe_next != safe_oe) ||
      (active_threshold_next != stall_threshold);

  // ------------------------------------------------------------ active set
  // One-expression forms for the formal flow.
  a_active_changes_only_on_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys) active_changes |-> commit_fire)
  else $error("cfg_ctrl: active set changes outside a commit cycle");

  a_commit_copies_whole_shadow :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_fire |->
                   active_o_next == shadow_o_reg && active_oe_next == shadow_oe_reg &&
                   active_threshold_next == shadow_threshold_reg)
  else $error("cfg_ctrl: commit does not copy the whole shadow");

  a_commit_only_unlocked :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_fire |->
                   !cfg_lock && !poisoned && word_valid)
  else $error("cfg_ctrl: commit with cfg_lock=%0b poison=%0b", cfg_lock, poisoned);

  a_active_never_changes_locked :
  assert property (@(posedge clk_sys) disable iff (rst_sys) !(cfg_lock && active_changes))
  else $error("cfg_ctrl: active set changes while cfg_lock");

  // Sampled-value forms on the outputs themselves.
  a_outputs_change_only_after_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys) history_ok && !$past(
      rst_sys
  ) && !($stable(
      safe_o
  ) && $stable(
      safe_oe
  ) && $stable(
      stall_threshold
  )) |-> $past(
      commit_fire
  ))
  else $error("cfg_ctrl: safe set or threshold changed without a commit");

  a_outputs_equal_shadow_after_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys) commit_fire |=> safe_o == $past(
      shadow_o_reg
  ) && safe_oe == $past(
      shadow_oe_reg
  ) && stall_threshold == $past(
      shadow_threshold_reg
  ))
  else $error("cfg_ctrl: active set after commit differs from the shadow");

  a_outputs_stable_while_locked :
  assert property (@(posedge clk_sys) disable iff (rst_sys) cfg_lock |=> $stable(
      safe_o
  ) && $stable(
      safe_oe
  ) && $stable(
      stall_threshold
  ))
  else $error("cfg_ctrl: safe set or threshold changed after a cycle with cfg_lock");

  // The same in the specification's terms, from the ports: the word taken on
  // the previous edge (not one that sampled rst_sys) is applied on this one;
  // a COMMIT is index 0x40 with value 0, and cfg_lock and the poison count
  // as sampled in the cycle that applies it. Checked after the first
  // rst_sys, since the input register holds a power-up value before it.
  logic        reset_seen = 1'b0;
  logic        word_taken = 1'b0;
  logic [31:0] word_taken_data;
  logic        commit_clean_prev = 1'b0;

  wire         commit_applied = word_taken && (word_taken_data == {CFG_COMMIT, 24'd0});

  always @(posedge clk_sys) begin
    if (rst_sys) reset_seen <= 1'b1;
    word_taken        <= s_cfg_valid && s_cfg_ready && !rst_sys;
    word_taken_data   <= s_cfg_data;
    commit_clean_prev <= commit_applied && !cfg_lock && !poisoned;
  end

  a_change_only_by_unlocked_commit :
  assert property (@(posedge clk_sys) disable iff (rst_sys) history_ok && reset_seen && !$past(
      rst_sys
  ) && !($stable(
      safe_o
  ) && $stable(
      safe_oe
  ) && $stable(
      stall_threshold
  )) |-> commit_clean_prev)
  else $error("cfg_ctrl: active set changed without an unlocked COMMIT on a clean shadow");

  a_unlocked_commit_lands :
  assert property (@(posedge clk_sys) disable iff (rst_sys) reset_seen && commit_applied &&
                   !cfg_lock && !poisoned |=> safe_o == $past(
      shadow_o_reg
  ) && safe_oe == $past(
      shadow_oe_reg
  ) && stall_threshold == $past(
      shadow_threshold_reg
  ))
  else $error("cfg_ctrl: unlocked COMMIT on a clean shadow did not land whole");

  a_reset_values :
  assert property (@(posedge clk_sys) history_ok && $past(
      rst_sys
  ) |-> safe_o == RESET_SAFE_O && safe_oe == RESET_SAFE_OE && stall_threshold == RESET_THRESHOLD &&
      !poisoned)
  else
    $error(
        "cfg_ctrl: active set %h/%h/%0d under rst_sys is not the parameter set",
        safe_o,
        safe_oe,
        stall_threshold
    );

  a_threshold_legal :
  assert property (@(posedge clk_sys) disable iff (rst_sys) history_ok && !$past(
      rst_sys
  ) |-> stall_threshold >= STALL_MIN_THRESHOLD)
  else $error("cfg_ctrl: active threshold %0d below the minimum", stall_threshold);

  // ------------------------------------------------------------ READ
  // The word in the input register, decoded from the specification's field
  // table here rather than taken from the design's decode.
  localparam int N_BANKS = (N_BIDIR + CFG_BANK_WIDTH - 1) / CFG_BANK_WIDTH;
  localparam int PADDED_PINS = CFG_MAX_BANKS * CFG_BANK_WIDTH;

  wire [7:0] applied_index = cfg_word[CFG_INDEX_MSB:CFG_INDEX_LSB];
  wire [23:0] applied_value = cfg_word[CFG_VALUE_MSB:CFG_VALUE_LSB];
  wire [6:0] applied_tag = applied_index[6:0];
  wire [7:0] applied_field = {2'b00, applied_index[5:0]};
  wire [3:0] applied_bank = applied_index[3:0];
  wire applied_read = word_valid && applied_index[CFG_READ_BIT];
  wire applied_shadow = applied_index[CFG_SHADOW_BIT];
  wire field_bank = (applied_field < CFG_THRESHOLD) && (int'(applied_bank) < N_BANKS);
  wire field_threshold = (applied_field == CFG_THRESHOLD);
  wire field_status = (applied_field == CFG_STATUS);
  wire field_commit_count = (applied_field == CFG_COMMIT_COUNT);
  wire field_stall_count = (applied_field == CFG_STALL_COUNT);
  wire field_read_only = field_status || field_commit_count || field_stall_count;
  // Only the writable fields have a shadow.
  wire read_field_known = field_bank || field_threshold || (field_read_only && !applied_shadow);
  wire read_ok = applied_read && read_field_known && (applied_value == '0);
  wire write_read_only = word_valid && !applied_index[CFG_READ_BIT] &&
      !applied_index[CFG_SHADOW_BIT] && field_read_only;

  function automatic logic [19:0] bank_bits(input logic [N_BIDIR-1:0] pins, input logic [3:0] bank);
    logic [PADDED_PINS-1:0] padded = '0;
    padded[N_BIDIR-1:0] = pins;
    return {4'd0, padded[int'(bank)*CFG_BANK_WIDTH+:CFG_BANK_WIDTH]};
  endfunction

  logic [19:0] expected_read;

  always_comb begin
    if (field_bank && applied_field < CFG_SAFE_OE_BASE) begin
      expected_read = bank_bits(applied_shadow ? shadow_o_reg : safe_o, applied_bank);
    end else if (field_bank) begin
      expected_read = bank_bits(applied_shadow ? shadow_oe_reg : safe_oe, applied_bank);
    end else if (field_threshold) begin
      expected_read = applied_shadow ? shadow_threshold_reg : stall_threshold;
    end else if (field_status) begin
      // Bit order of the specification's STATUS table.
      expected_read = {15'd0, guard_owned, poisoned, cfg_lock, guard_state};
    end else if (field_commit_count) begin
      expected_read = commit_count;
    end else begin
      expected_read = stall_count;
    end
  end

  // The value is sampled on the edge that applies the READ.
  a_active_readback :
  assert property (@(posedge clk_sys) disable iff (rst_sys) read_ok && !applied_shadow |=>
                   m_rec_valid && m_rec_data == {EVT_READBACK, 1'b0, $past(
      applied_tag
  ), $past(
      expected_read
  )})
  else
    $error(
        "cfg_ctrl: READ %h gave %h, expected value %h",
        $past(
            cfg_word
        ),
        m_rec_data,
        $past(
            expected_read
        )
    );

  a_shadow_readback :
  assert property (@(posedge clk_sys) disable iff (rst_sys) read_ok && applied_shadow |=>
                   m_rec_valid && m_rec_data == {EVT_READBACK, 1'b0, $past(
      applied_tag
  ), $past(
      expected_read
  )})
  else
    $error(
        "cfg_ctrl: shadow READ %h gave %h, shadow held %h",
        $past(
            cfg_word
        ),
        m_rec_data,
        $past(
            expected_read
        )
    );

  a_status_fields :
  assert property (@(posedge clk_sys) disable iff (rst_sys) read_ok && field_status |=>
                   m_rec_data[STATUS_GUARD_STATE_MSB:STATUS_GUARD_STATE_LSB] == $past(
      guard_state
  ) && m_rec_data[STATUS_CFG_LOCK_BIT] == $past(
      cfg_lock
  ) && m_rec_data[STATUS_POISONED_BIT] == $past(
      poisoned
  ) && m_rec_data[STATUS_OWNED_BIT] == $past(
      guard_owned
  ) && m_rec_data[EVT_VALUE_MSB:STATUS_OWNED_BIT+1] == '0)
  else $error("cfg_ctrl: STATUS READ gave %h", m_rec_data);

  a_read_error_code :
  assert property (@(posedge clk_sys) disable iff (rst_sys) applied_read && !read_ok |=>
                   m_rec_valid && poisoned && m_rec_data == {EVT_CFG_ERROR, 1'b0, $past(
      applied_tag
  ), $past(
      read_field_known
  ) ? CFG_ERR_BAD_VALUE : CFG_ERR_BAD_INDEX})
  else $error("cfg_ctrl: bad READ %h gave %h", $past(cfg_word), m_rec_data);

  a_read_changes_nothing :
  assert property (@(posedge clk_sys) disable iff (rst_sys) applied_read |=> $stable(
      shadow_o_reg
  ) && $stable(
      shadow_oe_reg
  ) && $stable(
      shadow_threshold_reg
  ) && $stable(
      safe_o
  ) && $stable(
      safe_oe
  ) && $stable(
      stall_threshold
  ) && $stable(
      commit_count
  ) && poisoned == ($past(
      poisoned
  ) || !$past(
      read_ok
  )))
  else $error("cfg_ctrl: READ %h changed the config state", $past(cfg_word));

  a_read_only_write_rejected :
  assert property (@(posedge clk_sys) disable iff (rst_sys) write_read_only |=>
                   m_rec_valid && poisoned && m_rec_data == {EVT_CFG_ERROR, 1'b0, $past(
      applied_tag
  ), CFG_ERR_BAD_INDEX} && $stable(
      shadow_o_reg
  ) && $stable(
      shadow_oe_reg
  ) && $stable(
      shadow_threshold_reg
  ))
  else $error("cfg_ctrl: write %h of a read-only field gave %h", $past(cfg_word), m_rec_data);

  // ------------------------------------------------------------ s_cfg
  a_ready_low_while_record :
  assert property (@(posedge clk_sys) m_rec_valid |-> !s_cfg_ready)
  else $error("cfg_ctrl: s_cfg_ready high while a config record waits");

  a_ready_low_in_reset :
  assert property (@(posedge clk_sys) history_ok && $past(rst_sys) && rst_sys |-> !s_cfg_ready)
  else $error("cfg_ctrl: s_cfg_ready high under rst_sys");

  a_record_register_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   word_valid && word_makes_record |-> !m_rec_valid)
  else $error("cfg_ctrl: a config record would overwrite a waiting one");

  // Environment rule: the source holds a word until it is taken.
  a_s_cfg_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   s_cfg_valid && !s_cfg_ready |=> s_cfg_valid)
  else $error("cfg_ctrl: s_cfg_valid dropped before s_cfg_ready (source rule)");

  a_s_cfg_data_stable :
  assert property (@(posedge clk_sys) disable iff (rst_sys) s_cfg_valid && !s_cfg_ready |=> $stable(
      s_cfg_data
  ))
  else
    $error(
        "cfg_ctrl: s_cfg_data changed from %h to %h while waiting (source rule)",
        $past(
            s_cfg_data
        ),
        s_cfg_data
    );

  // ------------------------------------------------------------ m_rec
  a_rec_valid_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   m_rec_valid && !m_rec_ready |=> m_rec_valid)
  else $error("cfg_ctrl: m_rec_valid dropped without m_rec_ready");

  a_rec_data_stable :
  assert property (@(posedge clk_sys) disable iff (rst_sys) m_rec_valid && !m_rec_ready |=> $stable(
      m_rec_data
  ))
  else
    $error(
        "cfg_ctrl: m_rec_data changed from %h to %h while waiting", $past(m_rec_data), m_rec_data
    );

  a_rec_type_is_cfg :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
                   m_rec_valid |-> (m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_COMMIT ||
                   m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_CFG_ERROR ||
                   m_rec_data[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_READBACK) &&
                   !m_rec_data[EVT_LOST_BIT])
  else $error("cfg_ctrl: malformed config record %h", m_rec_data);

  a_rec_valid_low_in_reset :
  assert property (@(posedge clk_sys) history_ok && $past(rst_sys) |-> !m_rec_valid)
  else $error("cfg_ctrl: m_rec_valid set under rst_sys");

endmodule

bind vox_scan_cfg_ctrl vox_scan_cfg_ctrl_chk #(
    .N_BIDIR      (N_BIDIR),
    .STALL_CYCLES (STALL_CYCLES),
    .RESET_SAFE_O (RESET_SAFE_O),
    .RESET_SAFE_OE(RESET_SAFE_OE)
) u_cfg_ctrl_chk (
    .*,
    // The waiting word and its record rule live in the common front end.
    .word_valid(u_front.word_valid),
    .cfg_word({word_index, word_value}),
    .word_makes_record(u_front.word_makes_record)
);
