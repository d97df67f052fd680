// Unit test of the common config front end vox_cfg_front against
// doc/vox_common.rst (Config front end). The testbench plays a small block
// around it: its own field table, shadow and active sets driven by the
// strobes, a block command 0x42 that a busy flag refuses, a lock that refuses
// COMMIT with code 4, and a random word_hold (also one that holds accepted
// commands, from word_ok). A model from the specification (decode, checks in
// their order, word_ok, poison, DISCARD, commit count, records, ready rule,
// timing, the acknowledged COMMIT) is compared with the front end every
// cycle. One core, two parameter sets: COMMIT_ACK 0 and 1.

module tb_vox_cfg_front_core #(
    parameter int COMMIT_ACK = 0,
    parameter NAME = "COMMIT_ACK=0"
) (
    output bit done,
    output int errors
);

  `include "vox_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int RST_MIN_CYCLES = 1;
  localparam int RST_MAX_CYCLES = 8;
  localparam int NUM_SEGMENTS = 60;
  localparam int SEGMENT_CYCLES_MIN = 500;
  localparam int SEGMENT_CYCLES_MAX = 4000;
  localparam int RATE_WORDS = 4000;
  localparam real RATE_TARGET = 1.0;
  localparam int COMMIT_LATENCY_TARGET = 4;
  localparam int COUNT_WRAP = 1 << 20;
  localparam int DRAIN_CYCLES_MAX = 2000;
  localparam int WATCHDOG_CYCLES = 6000000;
  localparam int MAX_FAIL_LINES = 40;

  // The block's field table. Fields 0 to 3 are writable, with widths and
  // minimums; 4 (STATUS), 5 (commands taken) and 6 (commit count) are
  // read-only, from the active READ only; the shadow READ reaches 0 to 3.
  localparam int NUM_RW_FIELDS = 4;
  localparam int FIELD_STATUS = 4;
  localparam int FIELD_CMD_COUNT = 5;
  localparam int FIELD_COMMIT_COUNT = 6;
  localparam int FIELD_WIDTH[NUM_RW_FIELDS] = '{8, 16, 20, 1};
  localparam int FIELD_MIN[NUM_RW_FIELDS] = '{0, 10, 'h100, 0};
  localparam logic [19:0] FIELD_RESET[NUM_RW_FIELDS] = '{20'h11, 20'd100, 20'h1000, 20'd0};
  // Block command 0x42: a value below 16; refused while the block is busy.
  localparam logic [7:0] CMD_KICK = 8'h42;
  localparam int CMD_VALUE_LIMIT = 16;
  localparam logic [19:0] CMD_ERR_BUSY = 20'd6;
  // COMMIT_ACK 1: the block acknowledges a commit 0 to ACK_DELAY_MAX cycles
  // after commit_en.
  localparam int ACK_DELAY_MAX = 6;

  // ------------------------------------------------------------------ DUT
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;  // asserted at power-up
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  wire s_cfg_ready;
  wire word_valid;
  wire [7:0] word_index;
  wire [23:0] word_value;
  wire word_is_read;
  wire word_is_shadow;
  wire [5:0] word_field;
  wire word_is_command;
  logic field_ok;
  logic value_ok;
  logic value_low;
  logic [19:0] read_value;
  logic [19:0] refuse_code;
  logic word_hold;
  wire word_ok;
  logic commit_ack_valid;
  wire commit_ack_ready;
  wire write_en;
  wire commit_en;
  wire reload_en;
  wire command_en;
  wire poisoned;
  wire [19:0] commit_count;
  wire m_rec_valid;
  logic m_rec_ready = 1'b0;
  wire [31:0] m_rec_data;

  vox_cfg_front #(
      .COMMIT_ACK(COMMIT_ACK)
  ) u_dut (
      .clk_sys         (clk_sys),
      .rst_sys         (rst_sys),
      .s_cfg_valid     (s_cfg_valid),
      .s_cfg_ready     (s_cfg_ready),
      .s_cfg_data      (s_cfg_data),
      .word_valid      (word_valid),
      .word_index      (word_index),
      .word_value      (word_value),
      .word_is_read    (word_is_read),
      .word_is_shadow  (word_is_shadow),
      .word_field      (word_field),
      .word_is_command (word_is_command),
      .field_ok        (field_ok),
      .value_ok        (value_ok),
      .value_low       (value_low),
      .read_value      (read_value),
      .refuse_code     (refuse_code),
      .word_hold       (word_hold),
      .word_ok         (word_ok),
      .commit_ack_valid(commit_ack_valid),
      .commit_ack_ready(commit_ack_ready),
      .write_en        (write_en),
      .commit_en       (commit_en),
      .reload_en       (reload_en),
      .command_en      (command_en),
      .poisoned        (poisoned),
      .commit_count    (commit_count),
      .m_rec_valid     (m_rec_valid),
      .m_rec_ready     (m_rec_ready),
      .m_rec_data      (m_rec_data)
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  int cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL %s t=%0t cycle=%0d %s", NAME, $time, cycles, msg);
  endtask

  // ------------------------------------------------------------------ the block
  // Its flops: the two sets, a count of accepted commands, the lock and busy
  // flags, word_hold, and junk that drives every block input the front end
  // must ignore for the word at hand. All start from random values; rst_sys
  // resets the sets and the count.
  logic [19:0] shadow_reg[NUM_RW_FIELDS];
  logic [19:0] active_reg[NUM_RW_FIELDS];
  logic [19:0] cmd_count_reg;
  logic lock_reg;
  logic busy_reg;
  logic [19:0] busy_code_reg;
  logic hold_reg;
  // Holds accepted block commands (a command waiting for a channel).
  logic hold_ok_reg;
  // COMMIT_ACK 1: a commit in flight, its acknowledge and the delay left.
  logic inflight_reg;
  logic ack_valid_reg;
  int ack_wait_reg;
  logic [2:0] junk_bits_reg;
  logic [19:0] junk_code_reg;
  logic [19:0] junk_value_reg;

  // Controls of the block's random flops, per segment.
  bit directed_mode = 1;
  int hold_pct = 0;
  int hold_ok_pct = 0;
  int ack_delay_max = 0;
  int lock_pct = 0;
  int busy_pct = 0;
  bit junk_on = 0;

  typedef struct packed {
    logic field_ok;
    logic value_ok;
    logic value_low;
    logic [19:0] read_value;
    logic [19:0] refuse_code;
  } block_in_t;

  function automatic logic [19:0] field_mask(input int field);
    return 20'((64'd1 << FIELD_WIDTH[field]) - 1);
  endfunction

  // The block's inputs for a word, from its decode and the block's flops.
  function automatic block_in_t block_eval(
      input logic valid, input logic is_read, input logic is_shadow, input logic is_command,
      input logic [5:0] field, input logic [23:0] value, input logic [19:0] count);
    block_in_t result;
    int fld;
    fld = int'(field);
    result.field_ok = junk_bits_reg[0];
    result.value_ok = junk_bits_reg[1];
    result.value_low = junk_bits_reg[2];
    result.read_value = junk_value_reg;
    result.refuse_code = junk_code_reg;
    if (!valid) return result;
    if (is_read) begin
      if (is_shadow) begin
        result.field_ok = fld < NUM_RW_FIELDS;
        if (fld < NUM_RW_FIELDS) result.read_value = shadow_reg[fld];
      end else begin
        result.field_ok = fld <= FIELD_COMMIT_COUNT;
        if (fld < NUM_RW_FIELDS) result.read_value = active_reg[fld];
        else if (fld == FIELD_STATUS) result.read_value = {16'h0, busy_reg, lock_reg, 2'b10};
        else if (fld == FIELD_CMD_COUNT) result.read_value = cmd_count_reg;
        else if (fld == FIELD_COMMIT_COUNT) result.read_value = count;
      end
    end else if (is_command) begin
      // COMMIT and DISCARD: only COMMIT's refuse code means anything.
      if ({2'b01, field} == CFG_COMMIT) begin
        result.refuse_code = lock_reg ? CFG_ERR_LOCKED : 20'd0;
      end else if ({2'b01, field} == CMD_KICK) begin
        result.field_ok = 1'b1;
        result.value_ok = value < CMD_VALUE_LIMIT;
        result.refuse_code = busy_reg ? busy_code_reg : 20'd0;
      end else if ({2'b01, field} != CFG_DISCARD) begin
        result.field_ok = 1'b0;
      end
    end else begin
      result.field_ok = fld < NUM_RW_FIELDS;
      if (fld < NUM_RW_FIELDS) begin
        result.value_ok  = (value & ~24'(field_mask(fld))) == 24'd0;
        result.value_low = value < 24'(FIELD_MIN[fld]);
      end
    end
    return result;
  endfunction

  // word_hold: random, or an accepted block command while hold_ok_reg, or a
  // COMMIT while one is in flight (COMMIT_ACK 1: one commit at a time).
  function automatic logic block_hold(input logic valid, input logic [7:0] index, input logic ok);
    if (hold_reg) return 1'b1;
    if (!valid) return 1'b0;
    if (hold_ok_reg && ok && index == CMD_KICK) return 1'b1;
    if (COMMIT_ACK != 0 && inflight_reg && index == CFG_COMMIT) return 1'b1;
    return 1'b0;
  endfunction

  block_in_t dut_block_in;
  always_comb begin
    dut_block_in = block_eval(
      word_valid,
      word_is_read,
      word_is_shadow,
      word_is_command,
      word_field,
      word_value,
      commit_count
    );
    field_ok = dut_block_in.field_ok;
    value_ok = dut_block_in.value_ok;
    value_low = dut_block_in.value_low;
    read_value = dut_block_in.read_value;
    refuse_code = dut_block_in.refuse_code;
  end

  // Apart from the block inputs above: word_hold uses word_ok, which the
  // front end makes from them.
  always_comb word_hold = block_hold(word_valid, word_index, word_ok);
  always_comb commit_ack_valid = (COMMIT_ACK != 0) ? ack_valid_reg : junk_bits_reg[0];

  // The block's sets follow the strobes; rst_sys resets them.
  always @(posedge clk_sys) begin
    if (rst_sys) begin
      for (int fld = 0; fld < NUM_RW_FIELDS; fld++) begin
        shadow_reg[fld] <= FIELD_RESET[fld];
        active_reg[fld] <= FIELD_RESET[fld];
      end
      cmd_count_reg <= '0;
      inflight_reg  <= 1'b0;
      ack_valid_reg <= 1'b0;
      ack_wait_reg  <= 0;
    end else begin
      if (commit_en) begin
        // A delay of 0 acknowledges in the cycle right after commit_en.
        inflight_reg  <= 1'b1;
        ack_wait_reg  <= $urandom_range(ack_delay_max);
        ack_valid_reg <= ack_delay_max == 0;
      end else if (inflight_reg && !ack_valid_reg) begin
        if (ack_wait_reg == 0) ack_valid_reg <= 1'b1;
        else ack_wait_reg <= ack_wait_reg - 1;
      end
      if (ack_valid_reg && commit_ack_ready) begin
        ack_valid_reg <= 1'b0;
        inflight_reg  <= 1'b0;
      end
      if (write_en && int'(word_field) < NUM_RW_FIELDS)
        shadow_reg[word_field] <= word_value[19:0] & field_mask(int'(word_field));
      if (commit_en)
        for (int fld = 0; fld < NUM_RW_FIELDS; fld++) active_reg[fld] <= shadow_reg[fld];
      if (reload_en)
        for (int fld = 0; fld < NUM_RW_FIELDS; fld++) shadow_reg[fld] <= active_reg[fld];
      if (command_en) cmd_count_reg <= cmd_count_reg + 20'd1;
    end
  end

  // Random behaviour of the block's other flops, per segment.

  always @(posedge clk_sys) begin
    hold_reg <= $urandom_range(99) < hold_pct;
    hold_ok_reg <= $urandom_range(99) < hold_ok_pct;
    // Lock and busy change rarely, so that both values meet many words; the
    // directed cases set them themselves.
    if (!directed_mode && $urandom_range(49) == 0) lock_reg <= $urandom_range(99) < lock_pct;
    if (!directed_mode && $urandom_range(49) == 0) begin
      busy_reg <= $urandom_range(99) < busy_pct;
      busy_code_reg <= ($urandom_range(1) == 0) ? CMD_ERR_BUSY : 20'($urandom_range(20'hF_FFFF, 6));
    end
    junk_bits_reg  <= junk_on ? 3'($urandom) : 3'b000;
    junk_code_reg  <= junk_on ? 20'($urandom) : 20'd0;
    junk_value_reg <= 20'($urandom);
  end

  // ------------------------------------------------------------------ model
  // Input register, record register, poison, commit count, accept_enable,
  // and the block's sets as the specification's strobes leave them.
  typedef struct {
    logic make_rec;
    logic [31:0] rec;
    logic wr;
    logic cm;
    logic rl;
    logic cd;
    logic set_poison;
    logic clr_poison;
    logic ok;  // word_ok: passes checks 1 to 5
    int code;  // 0 accepted, else the word's error code
  } outcome_t;

  bit model_known = 0;
  bit m_in_valid = 0;
  logic [31:0] m_in_word = '0;
  int m_in_cycle = 0;
  bit m_in_held = 0;
  bit m_rec_valid_q = 0;
  logic [31:0] m_rec_q = '0;
  bit m_poison = 0;
  logic [19:0] m_count = '0;
  bit m_accept_en = 0;
  logic [19:0] m_shadow[NUM_RW_FIELDS];
  logic [19:0] m_active[NUM_RW_FIELDS];
  logic [19:0] m_cmd_count = '0;

  function automatic logic [31:0] make_rec(input logic [3:0] kind, input logic [6:0] tag,
                                           input logic [19:0] value);
    return {kind, 1'b0, tag, value};
  endfunction

  // The checks in their order and what the word does.
  function automatic outcome_t decide(input logic [31:0] word, input block_in_t blk,
                                      input bit poison, input logic [19:0] count);
    outcome_t out;
    logic [7:0] index;
    logic [23:0] value;
    bit is_read;
    bit is_commit;
    bit is_discard;
    bit is_command;
    bit is_write;
    index = word[31:24];
    value = word[23:0];
    is_read = index[7];
    is_commit = index == CFG_COMMIT;
    is_discard = index == CFG_DISCARD;
    is_command = !is_read && index[6] && !is_commit && !is_discard;
    is_write = !is_read && !index[6];
    out = '{default: 0};
    if (!is_commit && !is_discard && !blk.field_ok) out.code = int'(CFG_ERR_BAD_INDEX);
    else if (((is_read || is_commit || is_discard) && value != 0) ||
             ((is_write || is_command) && !blk.value_ok))
      out.code = int'(CFG_ERR_BAD_VALUE);
    else if (is_write && blk.value_low) out.code = int'(CFG_ERR_THRESHOLD_LOW);
    if (out.code != 0) begin
      out.make_rec = 1;
      out.rec = make_rec(EVT_CFG_ERROR, index[6:0], 20'(out.code));
      out.set_poison = 1;
      return out;
    end
    if (is_commit && poison) begin
      out.code = int'(CFG_ERR_POISONED);
      out.make_rec = 1;
      out.rec = make_rec(EVT_CFG_ERROR, index[6:0], CFG_ERR_POISONED);
      out.rl = 1;
      out.clr_poison = 1;
    end else if ((is_commit || is_command) && blk.refuse_code != 0) begin
      out.code = int'(blk.refuse_code);
      out.make_rec = 1;
      out.rec = make_rec(EVT_CFG_ERROR, index[6:0], blk.refuse_code);
    end else if (is_commit) begin
      // COMMIT_ACK 1: the record waits for the block's acknowledge.
      out.cm = 1;
      out.ok = 1;
      out.make_rec = COMMIT_ACK == 0;
      out.rec = make_rec(EVT_COMMIT, 7'd0, count + 20'd1);
    end else if (is_discard) begin
      out.rl = 1;
      out.clr_poison = 1;
      out.ok = 1;
    end else if (is_command) begin
      out.cd = 1;
      out.ok = 1;
    end else if (is_write) begin
      out.wr = 1;
      out.ok = 1;
    end else begin
      out.ok = 1;
      out.make_rec = 1;
      out.rec = make_rec(EVT_READBACK, index[6:0], blk.read_value);
    end
    return out;
  endfunction

  function automatic block_in_t model_block_in();
    logic [7:0] index;
    index = m_in_word[31:24];
    return block_eval(
        1'b1,
        index[7],
        index[7] & index[6],
        !index[7] & index[6],
        index[5:0],
        m_in_word[23:0],
        m_count
    );
  endfunction

  // ------------------------------------------------------------------ scoreboard and counts
  logic [31:0] rec_expected_q[$];  // records made by the model, not yet delivered
  logic [31:0] delivered_log[$];
  int n_words = 0;
  int n_void = 0;
  int n_records = 0;
  int n_code[8];
  int n_refuse_other = 0;
  int n_commits = 0;
  int n_discards = 0;
  int n_writes = 0;
  int n_commands = 0;
  int n_reads = 0;
  int n_held_applies = 0;
  int n_rec_waits = 0;
  int n_acks = 0;
  int n_acks_waiting = 0;
  int n_commits_random = 0;
  int n_rec_stalls = 0;
  int n_resets = 0;
  int n_resets_busy = 0;
  int n_junk_words = 0;
  int commit_latency_max = 0;
  int n_commit_unheld = 0;
  bit rate_active = 0;
  int rate_cycles = 0;
  int rate_words = 0;
  bit prev_rst = 1'b1;

  task automatic check_outputs(input outcome_t out, input bit apply, input bit ready_exp,
                               input bit hold_exp);
    logic [7:0] index;
    index = m_in_word[31:24];
    if (word_hold !== hold_exp) fail($sformatf("word_hold = %0b, model %0b", word_hold, hold_exp));
    if (m_in_valid && word_ok !== out.ok)
      fail($sformatf("word_ok = %0b, model %0b (word %08h)", word_ok, out.ok, m_in_word));
    if (commit_ack_ready !== (COMMIT_ACK != 0 && !m_rec_valid_q))
      fail($sformatf(
           "commit_ack_ready = %0b, model %0b", commit_ack_ready, COMMIT_ACK != 0 && !m_rec_valid_q
           ));
    if (word_valid !== m_in_valid)
      fail($sformatf("word_valid = %0b, model %0b", word_valid, m_in_valid));
    else if (m_in_valid) begin
      if (word_index !== index || word_value !== m_in_word[23:0] || word_is_read !== index[7] ||
          word_is_shadow !== (index[7] & index[6]) || word_field !== index[5:0] ||
          word_is_command !== (!index[7] & index[6]))
        fail($sformatf(
             "decode of %08h: index %02h value %06h read %0b shadow %0b field %0d command %0b",
             m_in_word,
             word_index,
             word_value,
             word_is_read,
             word_is_shadow,
             word_field,
             word_is_command
             ));
    end
    if (poisoned !== m_poison) fail($sformatf("poisoned = %0b, model %0b", poisoned, m_poison));
    if (commit_count !== m_count)
      fail($sformatf("commit_count = %0d, model %0d", commit_count, m_count));
    if (m_rec_valid !== m_rec_valid_q)
      fail($sformatf("m_rec_valid = %0b, model %0b", m_rec_valid, m_rec_valid_q));
    else if (m_rec_valid_q && m_rec_data !== m_rec_q)
      fail($sformatf("m_rec_data = %08h, model %08h", m_rec_data, m_rec_q));
    if (s_cfg_ready !== ready_exp)
      fail($sformatf(
           "s_cfg_ready = %0b, model %0b (accept %0b record %0b word %0b %08h hold %0b)",
           s_cfg_ready,
           ready_exp,
           m_accept_en,
           m_rec_valid_q,
           m_in_valid,
           m_in_word,
           hold_exp
           ));
    if (!rst_sys) begin
      if (write_en !== (apply && out.wr) || commit_en !== (apply && out.cm) ||
          reload_en !== (apply && out.rl) || command_en !== (apply && out.cd))
        fail($sformatf(
             "strobes write/commit/reload/command = %0b%0b%0b%0b, model %0b%0b%0b%0b (word %s %08h)",
             write_en,
             commit_en,
             reload_en,
             command_en,
             apply && out.wr,
             apply && out.cm,
             apply && out.rl,
             apply && out.cd,
             m_in_valid ? "valid" : "none",
             m_in_word
             ));
    end
    for (int fld = 0; fld < NUM_RW_FIELDS; fld++) begin
      if (shadow_reg[fld] !== m_shadow[fld])
        fail($sformatf("shadow field %0d = %05h, model %05h", fld, shadow_reg[fld], m_shadow[fld]));
      if (active_reg[fld] !== m_active[fld])
        fail($sformatf("active field %0d = %05h, model %05h", fld, active_reg[fld], m_active[fld]));
    end
    if (cmd_count_reg !== m_cmd_count)
      fail($sformatf("commands taken %0d, model %0d", cmd_count_reg, m_cmd_count));
  endtask

  task automatic model_apply(input outcome_t out);
    int fld;
    fld = int'(m_in_word[29:24]);
    if (out.wr && fld < NUM_RW_FIELDS) m_shadow[fld] = m_in_word[19:0] & field_mask(fld);
    if (out.cm) begin
      for (int idx = 0; idx < NUM_RW_FIELDS; idx++) m_active[idx] = m_shadow[idx];
      if (COMMIT_ACK == 0) m_count = m_count + 20'd1;
      n_commits++;
      if (!directed_mode) n_commits_random++;
      if (!m_in_held) begin
        n_commit_unheld++;
        if (cycles - m_in_cycle > commit_latency_max) commit_latency_max = cycles - m_in_cycle;
      end
    end
    if (out.rl) for (int idx = 0; idx < NUM_RW_FIELDS; idx++) m_shadow[idx] = m_active[idx];
    if (out.cd) begin
      m_cmd_count = m_cmd_count + 20'd1;
      n_commands++;
    end
    if (out.set_poison) m_poison = 1;
    if (out.clr_poison) m_poison = 0;
    if (out.wr) n_writes++;
    if (out.rl && !out.make_rec) n_discards++;
    if (out.make_rec && out.rec[31:28] == EVT_READBACK) n_reads++;
    if (out.code >= 1 && out.code <= 7) n_code[out.code]++;
    else if (out.code != 0) n_refuse_other++;
    if (out.make_rec) begin
      if (m_rec_valid_q)
        fail($sformatf("record %08h made while the register holds %08h", out.rec, m_rec_q));
      m_rec_valid_q = 1;
      m_rec_q = out.rec;
      rec_expected_q.push_back(out.rec);
    end
  endtask

  // Word source (valid held with its data until the handshake) and sink.
  logic [31:0] word_q[$];
  int rec_ready_pct = 100;
  int offer_pct = 100;

  // Segments with valid_pct high send mostly words that pass, so that
  // accepted COMMITs (and their acknowledges) meet waiting records often.
  int valid_pct = 0;

  function automatic logic [31:0] valid_word();
    int fld;
    fld = $urandom_range(NUM_RW_FIELDS - 1);
    case ($urandom_range(
        9
    ))
      0, 1, 2: return {8'(fld), 24'($urandom_range(field_mask(fld), FIELD_MIN[fld]))};
      3, 4: return {CFG_COMMIT, 24'd0};
      5: return {8'h80 | 8'($urandom_range(FIELD_COMMIT_COUNT)), 24'd0};
      6: return {8'hC0 | 8'(fld), 24'd0};
      7: return {CFG_DISCARD, 24'd0};
      default: return {CMD_KICK, 24'($urandom_range(CMD_VALUE_LIMIT - 1))};
    endcase
  endfunction

  function automatic logic [31:0] random_word();
    logic [7:0] index;
    logic [23:0] value;
    int fld;
    int kind;
    if ($urandom_range(99) < valid_pct) return valid_word();
    kind  = $urandom_range(99);
    value = 24'd0;
    if (kind < 30) begin
      // A write to a table field, inside its range or at its edges.
      fld   = $urandom_range(NUM_RW_FIELDS - 1);
      index = 8'(fld);
      case ($urandom_range(
          5
      ))
        0: value = 24'(FIELD_MIN[fld]);
        1: value = 24'(FIELD_MIN[fld]) - 24'd1;
        2: value = 24'(field_mask(fld));
        3: value = 24'(field_mask(fld)) + 24'd1;
        default: value = 24'($urandom_range(field_mask(fld), FIELD_MIN[fld]));
      endcase
    end else if (kind < 36) begin
      index = 8'($urandom_range(63, NUM_RW_FIELDS));
      value = 24'($urandom);
    end else if (kind < 48) begin
      index = CFG_COMMIT;
      value = ($urandom_range(9) == 0) ? 24'($urandom_range(24'hFF_FFFF, 1)) : 24'd0;
    end else if (kind < 56) begin
      index = CFG_DISCARD;
      value = ($urandom_range(9) == 0) ? 24'(1) << $urandom_range(23) : 24'd0;
    end else if (kind < 64) begin
      index = CMD_KICK;
      value = ($urandom_range(3) == 0) ? 24'($urandom) : 24'($urandom_range(CMD_VALUE_LIMIT));
    end else if (kind < 68) begin
      index = 8'($urandom_range(8'h7F, 8'h43));
      value = 24'($urandom_range(3));
    end else if (kind < 80) begin
      index = 8'h80 | 8'($urandom_range(FIELD_COMMIT_COUNT));
      value = ($urandom_range(9) == 0) ? 24'($urandom) : 24'd0;
    end else if (kind < 86) begin
      index = 8'hC0 | 8'($urandom_range(NUM_RW_FIELDS - 1));
      value = ($urandom_range(9) == 0) ? 24'($urandom) : 24'd0;
    end else if (kind < 92) begin
      index = ($urandom_range(1) == 0) ? 8'($urandom_range(8'hBF, 8'h80 + FIELD_COMMIT_COUNT + 1)) :
          8'($urandom_range(8'hFF, 8'hC0 + NUM_RW_FIELDS));
      value = ($urandom_range(1) == 0) ? 24'($urandom) : 24'd0;
    end else begin
      return $urandom;
    end
    return {index, value};
  endfunction

  logic [31:0] offer_word = '0;
  bit offering = 0;

  always @(posedge clk_sys) begin : cycle_model
    block_in_t blk;
    outcome_t out;
    bit apply;
    bit ready_exp;
    bit hold_exp;
    bit ack_take;
    bit handshake;
    cycles++;
    if (cycles > WATCHDOG_CYCLES)
      $fatal(1, "FAIL watchdog: %0d clk_sys cycles without finishing", cycles);
    handshake = s_cfg_valid && s_cfg_ready;
    out = '{default: 0};
    apply = 0;
    ack_take = 0;
    if (model_known) begin
      if (m_in_valid) begin
        blk = model_block_in();
        out = decide(m_in_word, blk, m_poison, m_count);
      end
      hold_exp = block_hold(m_in_valid, m_in_word[31:24], out.ok);
      // An acknowledged COMMIT takes a free record register first; a word
      // whose record needs the register applies only when it is free and
      // not taken by an acknowledge at that edge.
      ack_take = COMMIT_ACK != 0 && commit_ack_valid && !m_rec_valid_q;
      if (COMMIT_ACK != 0 && commit_ack_valid && m_rec_valid_q) n_acks_waiting++;
      apply = m_in_valid && !hold_exp && !(out.make_rec && (m_rec_valid_q || ack_take));
      if (COMMIT_ACK == 0 && m_in_valid && out.make_rec && m_rec_valid_q)
        fail("a word that makes a record waits in the input register behind a record");
      if (m_in_valid && !hold_exp && out.make_rec && (m_rec_valid_q || ack_take)) n_rec_waits++;
      ready_exp = m_accept_en && !m_rec_valid_q && !(m_in_valid && (out.make_rec || hold_exp));
      check_outputs(out, apply, ready_exp, hold_exp);
    end
    if (rst_sys) begin
      if (model_known && !prev_rst) begin
        n_resets++;
        if (m_in_valid || m_rec_valid_q || m_poison) n_resets_busy++;
      end
      if (model_known && m_rec_valid_q && m_rec_ready) begin
        delivered_log.push_back(m_rec_data);
        void'(rec_expected_q.pop_front());
        n_records++;
      end
      if (handshake) n_void++;
      rec_expected_q.delete();
      model_known = 1;
      m_in_valid = 0;
      m_rec_valid_q = 0;
      m_poison = 0;
      m_count = '0;
      m_accept_en = 0;
      m_cmd_count = '0;
      for (int fld = 0; fld < NUM_RW_FIELDS; fld++) begin
        m_shadow[fld] = FIELD_RESET[fld];
        m_active[fld] = FIELD_RESET[fld];
      end
    end else if (model_known) begin
      if (m_rec_valid_q && m_rec_ready) begin
        delivered_log.push_back(m_rec_data);
        if (rec_expected_q.size() == 0 || rec_expected_q[0] !== m_rec_data)
          fail($sformatf(
               "record %08h delivered, expected %s",
               m_rec_data,
               rec_expected_q.size() ? $sformatf(
                   "%08h", rec_expected_q[0]
               ) : "none"
               ));
        if (rec_expected_q.size()) void'(rec_expected_q.pop_front());
        m_rec_valid_q = 0;
        n_records++;
      end else if (m_rec_valid_q) begin
        n_rec_stalls++;
      end
      if (m_in_valid && hold_exp) m_in_held = 1;
      if (ack_take) begin
        // The acknowledged commit's record, with the new count.
        m_count = m_count + 20'd1;
        m_rec_valid_q = 1;
        m_rec_q = make_rec(EVT_COMMIT, 7'd0, m_count);
        rec_expected_q.push_back(m_rec_q);
        n_acks++;
      end
      if (apply) begin
        if (m_in_held) n_held_applies++;
        if (junk_on) n_junk_words++;
        model_apply(out);
        m_in_valid = 0;
      end
      if (handshake) begin
        m_in_valid = 1;
        m_in_word  = s_cfg_data;
        m_in_cycle = cycles;
        m_in_held  = 0;
        n_words++;
        if (rate_active) rate_words++;
      end
      if (rate_active) rate_cycles++;
      m_accept_en = 1;
    end
    prev_rst = rst_sys;
    // Source: holds the word until its handshake (a reset voids the
    // handshake, and the word is gone with it).
    if (handshake || !offering) begin
      offering = 0;
      if (directed_mode) begin
        if (word_q.size() != 0) begin
          offering   = 1;
          offer_word = word_q.pop_front();
        end
      end else if ($urandom_range(99) < offer_pct) begin
        offering   = 1;
        offer_word = random_word();
      end
    end
    s_cfg_valid <= offering;
    s_cfg_data  <= offering ? offer_word : $urandom;
    m_rec_ready <= $urandom_range(99) < rec_ready_pct;
  end

  // ------------------------------------------------------------------ directed
  task automatic cycles_wait(input int count);
    repeat (count) @(negedge clk_sys);
  endtask

  task automatic pulse_rst_sys(input int count);
    @(negedge clk_sys);
    rst_sys = 1'b1;
    cycles_wait(count);
    rst_sys = 1'b0;
  endtask

  task automatic wait_idle(input int max_cycles = DRAIN_CYCLES_MAX);
    int guard;
    guard = 0;
    while (guard < max_cycles && (word_q.size() != 0 || offering || m_in_valid || m_rec_valid_q ||
                                  (COMMIT_ACK != 0 && inflight_reg)))
    begin
      @(negedge clk_sys);
      guard++;
    end
    if (guard >= max_cycles)
      fail($sformatf(
           "front end did not drain: %0d words queued, offering %0b, word %0b %08h, record %0b",
           word_q.size(),
           offering,
           m_in_valid,
           m_in_word,
           m_rec_valid_q
           ));
    cycles_wait(2);
  endtask

  // Sends words and compares the records delivered with a list written by
  // hand from the specification (independent of the model).
  task automatic send_expect(input string what, input logic [31:0] words[$],
                             input logic [31:0] expected[$]);
    delivered_log.delete();
    foreach (words[idx]) word_q.push_back(words[idx]);
    wait_idle();
    if (delivered_log.size() != expected.size()) begin
      fail($sformatf("%s: %0d records, expected %0d", what, delivered_log.size(), expected.size()));
      return;
    end
    foreach (expected[idx])
      if (delivered_log[idx] !== expected[idx])
        fail($sformatf(
             "%s: record %0d is %08h, expected %08h", what, idx, delivered_log[idx], expected[idx]
             ));
  endtask

  function automatic logic [31:0] err(input logic [7:0] index, input logic [19:0] code);
    return make_rec(EVT_CFG_ERROR, index[6:0], code);
  endfunction

  task automatic directed_cases();
    logic [19:0] count;
    hold_pct = 0;
    lock_pct = 0;
    busy_pct = 0;
    junk_on = 1;
    rec_ready_pct = 100;
    @(negedge clk_sys);
    lock_reg = 0;
    busy_reg = 0;

    // READs of the reset values, the STATUS and both counts.
    send_expect("reset READs",
                '{
                    32'h8000_0000,
                    32'h8100_0000,
                    32'hC200_0000,
                    32'h8400_0000,
                    32'h8500_0000,
                    32'h8600_0000
                },
                '{
                    make_rec(EVT_READBACK, 7'h00, 20'h11),
                    make_rec(EVT_READBACK, 7'h01, 20'd100),
                    make_rec(EVT_READBACK, 7'h42, 20'h1000),
                    make_rec(EVT_READBACK, 7'h04, 20'h2),
                    make_rec(EVT_READBACK, 7'h05, 20'd0),
                    make_rec(EVT_READBACK, 7'h06, 20'd0)
                });
    // Writes send nothing; COMMIT sends count 1; the active set follows.
    send_expect("writes and COMMIT",
                '{
                    32'h0000_00AB,
                    32'h0100_1234,
                    32'h0300_0001,
                    32'h4000_0000,
                    32'h8000_0000,
                    32'hC100_0000,
                    32'h8600_0000
                },
                '{
                    make_rec(EVT_COMMIT, 7'h00, 20'd1),
                    make_rec(EVT_READBACK, 7'h00, 20'hAB),
                    make_rec(EVT_READBACK, 7'h41, 20'h1234),
                    make_rec(EVT_READBACK, 7'h06, 20'd1)
                });
    // Checks in order: bad index beats bad value beats below minimum.
    send_expect("check order",
                '{
                    32'h07FF_FFFF,
                    32'h01FF_0000,
                    32'h0100_0009,
                    32'h9F12_3456,
                    32'h8001_0000,
                    32'hC400_0000,
                    32'h7F00_0001,
                    32'h4200_0010
                },
                '{
                    err(8'h07, 1),
                    err(8'h01, 2),
                    err(8'h01, 3),
                    err(8'h9F, 1),
                    err(8'h80, 2),
                    err(8'hC4, 1),
                    err(8'h7F, 1),
                    err(8'h42, 2)
                });
    // Poisoned: a COMMIT gets 5 and reloads the shadow; the next commits.
    send_expect("poisoned COMMIT",
                '{32'h0000_0055, 32'h0200_00FF, 32'h4000_0000, 32'hC000_0000, 32'h4000_0000},
                '{
                    err(8'h02, 3),
                    err(8'h40, 5),
                    make_rec(EVT_READBACK, 7'h40, 20'hAB),
                    make_rec(EVT_COMMIT, 7'h00, 20'd2)
                });
    // DISCARD: reloads, clears the poison, no record; with a value it is
    // a bad value and poisons.
    send_expect("DISCARD",
                '{
                    32'h0000_0066,
                    32'h0400_0000,
                    32'h4100_0000,
                    32'hC000_0000,
                    32'h4100_0001,
                    32'h4000_0000,
                    32'h4000_0000
                },
                '{
                    err(8'h04, 1),
                    make_rec(EVT_READBACK, 7'h40, 20'hAB),
                    err(8'h41, 2),
                    err(8'h40, 5),
                    make_rec(EVT_COMMIT, 7'h00, 20'd3)
                });
    // A COMMIT with a value is a bad value even when poisoned and locked.
    @(negedge clk_sys);
    lock_reg = 1;
    send_expect("locked",
                '{
                    32'h0000_0077,
                    32'h4000_0000,
                    32'hC000_0000,
                    32'h4000_0002,
                    32'h4000_0000,
                    32'h4000_0000
                },
                '{
                    err(8'h40, 4),
                    make_rec(EVT_READBACK, 7'h40, 20'h77),
                    err(8'h40, 2),
                    err(8'h40, 5),
                    err(8'h40, 4)
                });
    @(negedge clk_sys);
    lock_reg = 0;
    // Block command: accepted sends nothing; refused sends the block's code
    // and keeps the poison clear; a bad value poisons.
    send_expect("command", '{32'h4200_0003, 32'h8500_0000},
                '{make_rec(EVT_READBACK, 7'h05, 20'd1)});
    @(negedge clk_sys);
    busy_reg = 1;
    busy_code_reg = 20'hABCDE;
    send_expect("busy command",
                '{32'h4200_0003, 32'h4000_0000, 32'h4200_00FF, 32'h4000_0000, 32'h4000_0000},
                '{
                    err(8'h42, 20'hABCDE),
                    make_rec(EVT_COMMIT, 7'h00, 20'd4),
                    err(8'h42, 2),
                    err(8'h40, 5),
                    make_rec(EVT_COMMIT, 7'h00, 20'd5)
                });
    @(negedge clk_sys);
    busy_reg = 0;

    // One word a cycle: valid writes with no hold and no record waiting.
    for (int idx = 0; idx < RATE_WORDS; idx++)
      word_q.push_back({8'(idx % NUM_RW_FIELDS), 24'(FIELD_MIN[idx%NUM_RW_FIELDS])});
    wait (s_cfg_valid);
    @(negedge clk_sys);
    rate_active = 1;
    wait (word_q.size() == 0);
    rate_active = 0;
    wait_idle();
    $display("FIGURE cfg_front_words_per_cycle %s value=%0.4f target=1 (%0d words in %0d cycles)",
             NAME, real'(rate_words) / real'(rate_cycles), rate_words, rate_cycles);
    if (rate_words < RATE_TARGET * rate_cycles || rate_cycles < RATE_WORDS - 4)
      fail($sformatf("%0d words accepted in %0d cycles", rate_words, rate_cycles));

    // rst_sys with a record waiting and the next word offered: the record
    // vanishes, ready stays low until one edge after the release, and the
    // word is taken then.
    rec_ready_pct = 0;
    word_q.push_back(32'h8000_0000);
    word_q.push_back(32'h0000_0001);
    cycles_wait(8);
    if (!m_rec_valid || !s_cfg_valid || word_valid)
      fail("reset case: no record waiting and word offered before rst_sys");
    pulse_rst_sys(3);
    if (m_rec_valid || word_valid || poisoned || commit_count != 0 || s_cfg_ready)
      fail("record, word, poison, count or ready left after rst_sys");
    rec_ready_pct = 100;
    send_expect("after rst_sys", '{32'h8000_0000, 32'hC000_0000, 32'h8600_0000},
                '{
                    make_rec(EVT_READBACK, 7'h00, 20'h11),
                    make_rec(EVT_READBACK, 7'h40, 20'h1),
                    make_rec(EVT_READBACK, 7'h06, 20'd0)
                });
    // rst_sys with the poison set and a held word in the input register.
    word_q.push_back(32'h0700_0000);
    wait_idle();
    hold_pct = 100;
    word_q.push_back(32'h0000_0002);
    cycles_wait(10);
    if (!word_valid || !poisoned) fail("reset case: no held word or poison before rst_sys");
    pulse_rst_sys(1);
    if (word_valid || poisoned) fail("held word or poison left after rst_sys");
    hold_pct = 0;
    send_expect("after rst_sys with a held word", '{32'hC000_0000, 32'h4000_0000},
                '{make_rec(EVT_READBACK, 7'h40, 20'h11), make_rec(EVT_COMMIT, 7'h00, 20'd1)});

    // The commit count wraps at 20 bits.
    junk_on = 0;
    delivered_log.delete();
    count = commit_count;
    for (int idx = 0; idx < COUNT_WRAP + 2; idx++) word_q.push_back(32'h4000_0000);
    word_q.push_back(32'h8600_0000);
    wait_idle(4 * COUNT_WRAP);
    if (commit_count !== 20'(count + 20'd2))
      fail($sformatf(
           "commit count after 2^20 + 2 commits is %0d, expected %0d",
           commit_count,
           20'(count + 20'd2)
           ));
    if (delivered_log.size() != 0 && delivered_log[$] !== make_rec(
            EVT_READBACK, 7'h06, 20'(count + 20'd2)
        ))
      fail($sformatf("READ of the count after the wrap returned %08h", delivered_log[$]));
  endtask

  task automatic random_segment(input int index);
    int length;
    int reset_at;
    case ($urandom_range(
        3
    ))
      0: hold_pct = 0;
      1: hold_pct = 80;
      default: hold_pct = $urandom_range(50);
    endcase
    hold_ok_pct = ($urandom_range(2) == 0) ? $urandom_range(100) : 0;
    ack_delay_max = $urandom_range(ACK_DELAY_MAX);
    valid_pct = ($urandom_range(2) == 0) ? 80 : 0;
    lock_pct = (valid_pct != 0) ? $urandom_range(20) : $urandom_range(100);
    busy_pct = $urandom_range(100);
    junk_on = $urandom_range(1);
    case ($urandom_range(
        4
    ))
      0: rec_ready_pct = 100;
      1: rec_ready_pct = 5;
      default: rec_ready_pct = $urandom_range(100);
    endcase
    offer_pct = ($urandom_range(2) == 0) ? 100 : $urandom_range(100);
    length = $urandom_range(SEGMENT_CYCLES_MAX, SEGMENT_CYCLES_MIN);
    reset_at = (index < 4 || $urandom_range(2) == 0) ? $urandom_range(length - 1) : -1;
    $display(
        "%s segment %0d: hold %0d%% lock %0d%% busy %0d%% junk %0d rec ready %0d%% offer %0d%% %0d cycles%s",
        NAME, index, hold_pct, lock_pct, busy_pct, junk_on, rec_ready_pct, offer_pct, length,
        reset_at >= 0 ? " with rst_sys" : "");
    for (int cycle = 0; cycle < length; cycle++) begin
      @(negedge clk_sys);
      if (cycle == reset_at) pulse_rst_sys($urandom_range(RST_MAX_CYCLES, RST_MIN_CYCLES));
    end
  endtask

  initial begin
    errors = 0;
    done   = 0;
    for (int code = 0; code < 8; code++) n_code[code] = 0;
    // The block's flops start random, like the front end's.
    for (int fld = 0; fld < NUM_RW_FIELDS; fld++) begin
      shadow_reg[fld] = 20'($urandom);
      active_reg[fld] = 20'($urandom);
    end
    cmd_count_reg = 20'($urandom);
    lock_reg = 1'($urandom);
    busy_reg = 1'($urandom);
    busy_code_reg = 20'($urandom);
    hold_reg = 1'($urandom);
    hold_ok_reg = 1'($urandom);
    inflight_reg = 1'($urandom);
    ack_valid_reg = 1'($urandom);
    ack_wait_reg = $urandom_range(ACK_DELAY_MAX);
    junk_bits_reg = 3'($urandom);
    junk_code_reg = 20'($urandom);
    junk_value_reg = 20'($urandom);
    cycles_wait($urandom_range(6, 2));
    rst_sys = 1'b0;
    cycles_wait(2);
    directed_cases();

    directed_mode = 0;
    for (int index = 0; index < NUM_SEGMENTS; index++) random_segment(index);
    // The word on offer, if any, stays until its handshake.
    directed_mode = 1;
    hold_pct = 0;
    hold_ok_pct = 0;
    rec_ready_pct = 100;
    wait_idle();
    if (rec_expected_q.size() != 0)
      fail($sformatf(
           "%0d records made and never delivered, the first %08h",
           rec_expected_q.size(),
           rec_expected_q[0]
           ));

    $display("FIGURE cfg_front_commit_latency %s value=%0d target<=%0d (%0d commits never held)",
             NAME, commit_latency_max, COMMIT_LATENCY_TARGET, n_commit_unheld);
    if (commit_latency_max > COMMIT_LATENCY_TARGET || n_commit_unheld == 0)
      fail($sformatf("commit effective %0d cycles after its handshake", commit_latency_max));
    $display(
        "COVER words=%0d void=%0d records=%0d commits=%0d discards=%0d writes=%0d commands=%0d reads=%0d",
        n_words, n_void, n_records, n_commits, n_discards, n_writes, n_commands, n_reads);
    $display("COVER codes 1..7 = %0d %0d %0d %0d %0d %0d %0d, other refuse codes %0d", n_code[1],
             n_code[2], n_code[3], n_code[4], n_code[5], n_code[6], n_code[7], n_refuse_other);
    $display("COVER held_applies=%0d rec_stalls=%0d resets=%0d busy=%0d junk_words=%0d",
             n_held_applies, n_rec_stalls, n_resets, n_resets_busy, n_junk_words);
    $display("COVER acks=%0d acks waiting for the record register=%0d words waiting for it=%0d",
             n_acks, n_acks_waiting, n_rec_waits);
    $display("COVER commits in the random segments=%0d", n_commits_random);
    if (n_commits_random < 500) fail("random segments: too few accepted COMMITs");
    if (COMMIT_ACK != 0 && (n_acks < 1000 || n_rec_waits < 10 || n_acks_waiting < 100))
      fail("acknowledged commits: stimulus did not reach every situation often enough");
    if (n_code[1] < 100 || n_code[2] < 100 || n_code[3] < 100 || n_code[4] < 100 ||
        n_code[5] < 100 || n_code[6] < 20 || n_refuse_other < 20 || n_commits < 1000 ||
        n_discards < 100 || n_writes < 1000 || n_commands < 100 || n_reads < 1000 ||
        n_held_applies < 1000 || n_rec_stalls < 1000 || n_resets < 10 || n_resets_busy < 5 ||
        n_void < 1 || n_junk_words < 1000)
      fail("stimulus did not reach every situation often enough");
    done = 1;
  end

endmodule

module tb_vox_cfg_front;
  int seed = 0;
  bit done;
  int errors;

  tb_vox_cfg_front_core #(
      .COMMIT_ACK(0),
      .NAME("COMMIT_ACK=0")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_vox_cfg_front COMMIT_ACK=0 seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_vox_cfg_front COMMIT_ACK=0 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_vox_cfg_front COMMIT_ACK=0 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule

module tb_vox_cfg_front_ack;
  int seed = 0;
  bit done;
  int errors;

  tb_vox_cfg_front_core #(
      .COMMIT_ACK(1),
      .NAME("COMMIT_ACK=1")
  ) u_core (
      .done  (done),
      .errors(errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_vox_cfg_front_ack COMMIT_ACK=1 seed=%0d", seed);
    wait (done);
    if (errors == 0) begin
      $display("PASS tb_vox_cfg_front_ack COMMIT_ACK=1 seed=%0d", seed);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_vox_cfg_front_ack COMMIT_ACK=1 seed=%0d: %0d errors", seed, errors);
    end
  end
endmodule
