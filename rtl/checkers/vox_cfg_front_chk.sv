// Bound checker for vox_cfg_front: ready low through rst_sys, the input word
// held until it applies, strobes one at a time and only when the word
// applies, the record register never overwritten nor dropped, at most one
// record a word, the poison and the commit count changed only by their rules,
// and a block's COMMIT acknowledge held until it is taken.

module vox_cfg_front_chk #(
    parameter int COMMIT_ACK = 0
) (
    input logic        clk_sys,
    input logic        rst_sys,
    input logic        s_cfg_valid,
    input logic        s_cfg_ready,
    input logic [31:0] s_cfg_data,
    input logic        word_valid,
    input logic [ 7:0] word_index,
    input logic [23:0] word_value,
    input logic        word_is_read,
    input logic        word_hold,
    input logic        word_ok,
    input logic        commit_ack_valid,
    input logic        commit_ack_ready,
    input logic        write_en,
    input logic        commit_en,
    input logic        reload_en,
    input logic        command_en,
    input logic        poisoned,
    input logic [19:0] commit_count,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [31:0] m_rec_data,
    input logic        word_apply,
    input logic        word_makes_record,
    input logic        ack_take
);

  localparam logic [3:0] REC_COMMIT = 4'h5;
  localparam logic [3:0] REC_CFG_ERROR = 4'h6;
  localparam logic [3:0] REC_READBACK = 4'h7;
  localparam logic [7:0] INDEX_COMMIT = 8'h40;
  localparam logic [7:0] INDEX_DISCARD = 8'h41;

  wire cfg_handshake = s_cfg_valid && s_cfg_ready;
  wire rec_handshake = m_rec_valid && m_rec_ready;
  wire ack_handshake = commit_ack_valid && commit_ack_ready;
  wire any_strobe = write_en || commit_en || reload_en || command_en;

  // Ready and the input register.
  a_ready_low_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !s_cfg_ready)
  else $error("cfg_front: s_cfg_ready high after a rst_sys edge");

  a_word_empty_after_reset :
  assert property (@(posedge clk_sys) rst_sys |=> !word_valid && !m_rec_valid && !poisoned &&
      commit_count == 0)
  else $error("cfg_front: input, record register, poison or count not cleared by rst_sys");

  // A word is taken only while the record register is free.
  a_take_only_record_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys) cfg_handshake |-> !m_rec_valid)
  else $error("cfg_front: word taken while a record waits");

  a_taken_word_waits :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      cfg_handshake |=> word_valid && {word_index, word_value} == $past(
      s_cfg_data
  ))
  else $error("cfg_front: the word taken is not in the input register");

  // A held word stays and does nothing.
  a_hold_no_strobe :
  assert property (@(posedge clk_sys) disable iff (rst_sys) word_hold |-> !any_strobe)
  else $error("cfg_front: strobe while the block holds the word");

  a_held_word_stays :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      word_valid && word_hold |=> word_valid && $stable(
      word_index
  ) && $stable(
      word_value
  ))
  else $error("cfg_front: a held word left the input register");

  a_strobe_needs_word :
  assert property (@(posedge clk_sys) disable iff (rst_sys) any_strobe |-> word_valid)
  else $error("cfg_front: strobe without a word");

  a_strobes_onehot0 :
  assert property (@(posedge clk_sys) disable iff (rst_sys) $onehot0(
      {write_en, commit_en, reload_en, command_en}
  ))
  else $error("cfg_front: several strobes at one edge");

  a_strobe_only_accepted :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      write_en || commit_en || command_en |-> word_ok)
  else $error("cfg_front: strobe for a word that fails a check");

  a_commit_strobe_index :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      commit_en |-> word_index == INDEX_COMMIT && word_value == 0)
  else $error("cfg_front: commit_en for index %h value %h", word_index, word_value);

  a_reload_index :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      reload_en |-> (word_index == INDEX_COMMIT && poisoned) || word_index == INDEX_DISCARD)
  else $error("cfg_front: reload_en for index %h", word_index);

  a_write_strobe_index :
  assert property (@(posedge clk_sys) disable iff (rst_sys) write_en |-> word_index[7:6] == 2'b00)
  else $error("cfg_front: write_en for index %h", word_index);

  a_command_strobe_index :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      command_en |-> word_index[7:6] == 2'b01 && word_index != INDEX_COMMIT &&
      word_index != INDEX_DISCARD)
  else $error("cfg_front: command_en for index %h", word_index);

  // Poison: set only by a rejected word that applies, cleared only with a
  // reload. The one-edge rules below start one edge after the first rst_sys
  // edge, when the flops they compare hold a reset value.
  logic reset_seen = 1'b0;
  logic rst_sys_prev = 1'b1;
  always_ff @(posedge clk_sys) begin
    if (rst_sys) reset_seen <= 1'b1;
    rst_sys_prev <= rst_sys;
  end
  wire step_checked = reset_seen && !rst_sys && !rst_sys_prev;

  a_poison_rises_on_reject :
  assert property (@(posedge clk_sys) step_checked && poisoned && !$past(
      poisoned
  ) |-> $past(
      word_apply && !word_ok
  ))
  else $error("cfg_front: poison set without a rejected word");

  a_poison_falls_on_reload :
  assert property (@(posedge clk_sys) step_checked && !poisoned && $past(
      poisoned
  ) |-> $past(
      reload_en
  ))
  else $error("cfg_front: poison cleared without a reload");

  // Record register: held while valid and not ready.
  a_rec_held :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("cfg_front: record register changed while its record waits");

  a_rec_types :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid |-> m_rec_data[31:28] inside {REC_COMMIT, REC_CFG_ERROR, REC_READBACK} &&
      !m_rec_data[27])
  else $error("cfg_front: record %h of a type cfg never sends", m_rec_data);

  a_commit_record_count :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      m_rec_valid && m_rec_data[31:28] == REC_COMMIT |-> m_rec_data[26:0] == {7'd0, commit_count})
  else $error("cfg_front: COMMIT record %h, commit count %0d", m_rec_data, commit_count);

  // The commit count steps by one, only at a commit (COMMIT_ACK 0) or an
  // acknowledge (COMMIT_ACK 1).
  wire count_step = (COMMIT_ACK != 0) ? ack_handshake : commit_en;

  a_count_rule :
  assert property (@(posedge clk_sys) step_checked |-> commit_count == $past(
      commit_count
  ) + 20'($past(
      count_step
  )))
  else $error("cfg_front: commit count %0d broke its rule", commit_count);

  // With COMMIT_ACK 1 the block's acknowledge, once raised, holds until the
  // front end takes it. With COMMIT_ACK 0 the front end ignores it.
  if (COMMIT_ACK != 0) begin : g_ack
    a_ack_held :
    assert property (@(posedge clk_sys) disable iff (rst_sys)
        commit_ack_valid && !commit_ack_ready |=> commit_ack_valid)
    else $error("cfg_front: commit_ack_valid withdrawn before commit_ack_ready");
  end

  if (COMMIT_ACK == 0) begin : g_no_ack
    a_no_ack_without_parameter :
    assert property (@(posedge clk_sys) !commit_ack_ready)
    else $error("cfg_front: commit_ack_ready high with COMMIT_ACK 0");
  end

  // Records conserved: the record register is loaded only when free, by the
  // applying word or an acknowledge, and a load is always seen on m_rec.
  wire rec_load = (word_apply && word_makes_record) || ack_take;

  a_load_only_free :
  assert property (@(posedge clk_sys) disable iff (rst_sys) rec_load |-> !m_rec_valid)
  else $error("cfg_front: record register loaded over a waiting record");

  a_load_seen :
  assert property (@(posedge clk_sys) disable iff (rst_sys) rec_load |=> m_rec_valid)
  else $error("cfg_front: a record was made but never offered");

  a_ack_before_word :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      ack_take |-> !(word_apply && word_makes_record))
  else $error("cfg_front: an acknowledge and a word's record at one edge");

  // A word applies once, so it makes at most one record, and a word that
  // does not apply stays.
  a_apply_once :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      word_apply && !cfg_handshake |=> !word_valid)
  else $error("cfg_front: word still waiting after it applied");

  a_word_stays :
  assert property (@(posedge clk_sys) disable iff (rst_sys)
      word_valid && !word_apply |=> word_valid && $stable(
      word_index
  ) && $stable(
      word_value
  ))
  else $error("cfg_front: a word left the input register without applying");

  a_strobe_means_apply :
  assert property (@(posedge clk_sys) disable iff (rst_sys) any_strobe |-> word_apply)
  else $error("cfg_front: strobe for a word that does not apply");

endmodule

bind vox_cfg_front vox_cfg_front_chk #(.COMMIT_ACK(COMMIT_ACK)) u_cfg_front_chk (.*);
