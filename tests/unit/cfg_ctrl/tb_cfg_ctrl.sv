// Unit test of vox_scan_cfg_ctrl against a cycle model of the specification's
// Configuration section: shadow and active sets, the error checks in order,
// poison, DISCARD, READ of the active and the shadow set, the read-only
// STATUS, commit count and stall counter (guard inputs driven here), locked
// COMMIT, the commit count, the accept enable, input and record registers
// behind s_cfg_ready, back-pressure, rst_sys at random points and words held
// valid through rst_sys (void on a reset edge).

module tb_cfg_ctrl #(
    parameter int N_BIDIR = 16,
    parameter int STALL_CYCLES = 800000,
    parameter logic [N_BIDIR-1:0] RESET_SAFE_O = '0,
    parameter logic [N_BIDIR-1:0] RESET_SAFE_OE = '0
);
  `include "vox_scan_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int N_BANKS = (N_BIDIR + CFG_BANK_WIDTH - 1) / CFG_BANK_WIDTH;
  localparam int N_FIELDS_MAX = 128;
  localparam logic [19:0] THRESHOLD_MAX = 20'hF_FFFF;
  localparam logic [19:0] COMMIT_COUNT_MAX = 20'hF_FFFF;
  localparam logic [31:0] WORD_COMMIT = {CFG_COMMIT, 24'h0};
  localparam logic [31:0] WORD_DISCARD = {CFG_DISCARD, 24'h0};
  // Requirement: a permitted commit takes effect within 4 cycles.
  localparam int COMMIT_LATENCY_TARGET = 4;
  localparam int LATENCY_GIVE_UP = 16;
  localparam int BURST_WORDS = 64;
  localparam int READ_BURST_WORDS = 16;
  localparam int HOLD_CYCLES = 24;
  localparam int RANDOM_WORDS = 20000;
  localparam int RANDOM_RESET_ODDS = 300;
  // Enough commits to pass the 20-bit count through its wrap to 0.
  localparam int WRAP_COMMITS = (1 << 20) + 2;
  localparam longint WATCHDOG_CYCLES = 8_000_000;
  localparam int DRAIN_LIMIT = 5000;
  localparam int MAX_FAIL_LINES = 40;

  localparam int READY_ALWAYS = 0;
  localparam int READY_NEVER = 1;
  localparam int READY_RANDOM = 2;
  localparam int LOCK_LOW = 0;
  localparam int LOCK_HIGH = 1;
  localparam int LOCK_RANDOM = 2;
  // cfg_lock as the stall guard makes it from the driven guard inputs.
  localparam int LOCK_FROM_GUARD = 3;
  // Guard inputs (guard_state, guard_owned, stall_count): held at the hold_*
  // values, random (a guard-like counter or any value), or each cycle's own
  // number, so that a READ shows the cycle it sampled.
  localparam int STATUS_HOLD = 0;
  localparam int STATUS_RANDOM = 1;
  localparam int STATUS_EDGES = 2;

  // Typed from the specification's Configuration section: READ bit, shadow
  // bit, read-only fields and the STATUS bits.
  localparam int SPEC_READ_BIT = 7;
  localparam int SPEC_SHADOW_BIT = 6;
  localparam logic [5:0] FIELD_THRESHOLD = 6'h20;
  localparam logic [5:0] FIELD_STATUS = 6'h30;
  localparam logic [5:0] FIELD_COMMIT_COUNT = 6'h31;
  localparam logic [5:0] FIELD_STALL_COUNT = 6'h32;
  localparam logic [7:0] READ_STATUS = 8'hB0;
  localparam logic [7:0] READ_COMMIT_COUNT = 8'hB1;
  localparam logic [7:0] READ_STALL_COUNT = 8'hB2;
  localparam logic [7:0] SHADOW_READ_BASE = 8'hC0;
  localparam int SPEC_STATUS_LOCK_BIT = 2;
  localparam int SPEC_STATUS_POISON_BIT = 3;
  localparam int SPEC_STATUS_OWNED_BIT = 4;
  localparam logic [19:0] STALL_COUNT_MAX = 20'hF_FFFF;
  localparam logic [19:0] STALL_RELOAD = 20'd3;

  // ------------------------------------------------------------------ DUT
  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  logic cfg_lock = 1'b0;
  logic m_rec_ready = 1'b0;
  logic [1:0] guard_state = GUARD_IDLE;
  logic guard_owned = 1'b0;
  logic [19:0] stall_count = 20'd3;
  wire s_cfg_ready;
  wire [N_BIDIR-1:0] safe_o;
  wire [N_BIDIR-1:0] safe_oe;
  wire [19:0] stall_threshold;
  wire m_rec_valid;
  wire [31:0] m_rec_data;

  vox_scan_cfg_ctrl #(
      .N_BIDIR      (N_BIDIR),
      .STALL_CYCLES (STALL_CYCLES),
      .RESET_SAFE_O (RESET_SAFE_O),
      .RESET_SAFE_OE(RESET_SAFE_OE)
  ) u_dut (
      .clk_sys        (clk_sys),
      .rst_sys        (rst_sys),
      .s_cfg_valid    (s_cfg_valid),
      .s_cfg_ready    (s_cfg_ready),
      .s_cfg_data     (s_cfg_data),
      .cfg_lock       (cfg_lock),
      .guard_state    (guard_state),
      .guard_owned    (guard_owned),
      .stall_count    (stall_count),
      .safe_o         (safe_o),
      .safe_oe        (safe_oe),
      .stall_threshold(stall_threshold),
      .m_rec_valid    (m_rec_valid),
      .m_rec_ready    (m_rec_ready),
      .m_rec_data     (m_rec_data)
  );

  always #(CLK_HALF) clk_sys = ~clk_sys;

  // ------------------------------------------------------------------ bookkeeping
  typedef struct packed {
    logic [N_BIDIR-1:0] o;
    logic [N_BIDIR-1:0] oe;
    logic [19:0]        threshold;
  } cfg_set_t;

  typedef struct packed {
    logic        has_record;
    logic [31:0] record;
    logic        committed;
  } apply_t;

  // The guard inputs as they stand in the cycle a word is applied.
  typedef struct packed {
    logic [1:0]  state;
    logic        owned;
    logic [19:0] count;
  } guard_in_t;

  int errors = 0;
  int seed = 0;
  longint edges = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t cycle=%0d %s", $time, edges, msg);
  endtask

  function automatic cfg_set_t reset_set();
    cfg_set_t set_value;
    set_value.o = RESET_SAFE_O;
    set_value.oe = RESET_SAFE_OE;
    set_value.threshold = STALL_CYCLES[19:0];
    return set_value;
  endfunction

  function automatic logic [31:0] make_record(input logic [3:0] rec_type, input logic [6:0] tag,
                                              input logic [19:0] value);
    return {rec_type, 1'b0, tag, value};
  endfunction

  function automatic logic [31:0] error_record(input logic [7:0] index, input logic [19:0] code);
    return make_record(EVT_CFG_ERROR, index[6:0], code);
  endfunction

  // Pins of a bank that exist: bank bits at or beyond N_BIDIR are outside the field.
  function automatic logic [15:0] bank_mask(input int bank);
    int pins;
    pins = N_BIDIR - bank * CFG_BANK_WIDTH;
    if (pins >= CFG_BANK_WIDTH) return 16'hFFFF;
    if (pins <= 0) return 16'h0000;
    return 16'((32'd1 << pins) - 32'd1);
  endfunction

  function automatic logic [15:0] bank_bits(input logic [N_BIDIR-1:0] pins, input int bank);
    logic [15:0] bits;
    bits = '0;
    for (int bit_index = 0; bit_index < CFG_BANK_WIDTH; bit_index++) begin
      if (bank * CFG_BANK_WIDTH + bit_index < N_BIDIR)
        bits[bit_index] = pins[bank*CFG_BANK_WIDTH+bit_index];
    end
    return bits;
  endfunction

  // A READ's tag is index[6:0]: bit 6 selects the shadow set, [5:0] is the
  // field. Banks and the threshold read from either set; the read-only
  // fields (STATUS and the two counts) only from the active READ.
  function automatic logic read_field_known(input logic [6:0] tag);
    logic [5:0] field;
    logic       shadow;
    field  = tag[5:0];
    shadow = tag[SPEC_SHADOW_BIT];
    if (field == FIELD_THRESHOLD) return 1'b1;
    if (field < FIELD_THRESHOLD) return int'(field[3:0]) < N_BANKS;
    if (field == FIELD_STATUS || field == FIELD_COMMIT_COUNT || field == FIELD_STALL_COUNT)
      return !shadow;
    return 1'b0;
  endfunction

  function automatic logic [19:0] field_value(input cfg_set_t set_value, input logic [5:0] field);
    if (field == FIELD_THRESHOLD) return set_value.threshold;
    if (field < CFG_SAFE_OE_BASE[5:0]) return {4'h0, bank_bits(set_value.o, int'(field[3:0]))};
    return {4'h0, bank_bits(set_value.oe, int'(field[3:0]))};
  endfunction

  function automatic logic [19:0] status_value(input guard_in_t guard_in, input logic lock,
                                               input logic poisoned);
    logic [19:0] value;
    value = '0;
    value[1:0] = guard_in.state;
    value[SPEC_STATUS_LOCK_BIT] = lock;
    value[SPEC_STATUS_POISON_BIT] = poisoned;
    value[SPEC_STATUS_OWNED_BIT] = guard_in.owned;
    return value;
  endfunction

  // Codes 1 to 3, from the word alone, in the specification's order; 0 passes.
  function automatic logic [19:0] word_error(input logic [31:0] word);
    logic [ 7:0] index;
    logic [23:0] value;
    int          bank;
    index = word[CFG_INDEX_MSB:CFG_INDEX_LSB];
    value = word[CFG_VALUE_MSB:CFG_VALUE_LSB];
    bank  = int'(index[3:0]);
    if (index[SPEC_READ_BIT]) begin
      if (!read_field_known(index[6:0])) return CFG_ERR_BAD_INDEX;
      return (value != 24'h0) ? CFG_ERR_BAD_VALUE : 20'd0;
    end
    if (index < CFG_THRESHOLD) begin
      if (bank >= N_BANKS) return CFG_ERR_BAD_INDEX;
      if (value[23:16] != 8'h0 || (value[15:0] & ~bank_mask(bank)) != 16'h0)
        return CFG_ERR_BAD_VALUE;
      return 20'd0;
    end
    if (index == CFG_THRESHOLD) begin
      if (value[23:20] != 4'h0) return CFG_ERR_BAD_VALUE;
      if (value[19:0] < STALL_MIN_THRESHOLD) return CFG_ERR_THRESHOLD_LOW;
      return 20'd0;
    end
    if (index == CFG_COMMIT || index == CFG_DISCARD)
      return (value != 24'h0) ? CFG_ERR_BAD_VALUE : 20'd0;
    return CFG_ERR_BAD_INDEX;
  endfunction

  function automatic logic makes_record(input logic [31:0] word);
    logic [7:0] index;
    index = word[CFG_INDEX_MSB:CFG_INDEX_LSB];
    return (word_error(word) != 20'd0) || index[CFG_READ_BIT] || (index == CFG_COMMIT);
  endfunction

  // ------------------------------------------------------------------ reference model
  cfg_set_t m_active;
  cfg_set_t m_shadow;
  logic m_poison = 1'b0;
  logic [19:0] m_count = '0;
  logic m_in_valid = 1'b0;
  logic [31:0] m_in_word = '0;
  longint m_in_edge = 0;
  logic m_rec_v = 1'b0;
  logic [31:0] m_rec_d = '0;
  logic m_known = 1'b0;  // a reset edge has been seen
  logic m_accept_en = 1'b0;  // accept_enable: cleared by rst_sys, set on every other edge
  logic m_last_edge_reset = 1'b0;
  logic m_locked_retry = 1'b0;  // a locked COMMIT left the shadow for a retry

  // Coverage.
  int cov_code[6];
  int cov_index[256];
  int cov_read_field[N_FIELDS_MAX];
  int cov_thr63 = 0;
  int cov_thr0 = 0;
  int cov_thr64_committed = 0;
  int cov_thrmax_committed = 0;
  int cov_out_bank_high = 0;
  int cov_out_bank_partial = 0;
  int cov_out_thr = 0;
  int cov_out_commit = 0;
  int cov_out_discard = 0;
  int cov_out_read = 0;
  int cov_poison_commit = 0;
  int cov_poison_locked_commit = 0;
  int cov_poison_discard = 0;
  int cov_locked_retry_landed = 0;
  int cov_commits = 0;
  int cov_wrap = 0;
  int cov_resets = 0;
  int cov_reset_rec_pending = 0;
  int cov_reset_word_in_input = 0;
  int cov_reset_poisoned = 0;
  int cov_reset_shadow_dirty = 0;
  int cov_ready_low_record_wait = 0;
  int first_reset_cycle_ready_high = 0;
  int ready_wrong_after_reset = 0;
  int cov_void_handshakes = 0;
  int cov_void_record_words = 0;
  int cov_void_plain_words = 0;
  int cov_held_taken_after_reset = 0;
  // READs of the read-only fields and of the shadow set.
  int cov_status_state[4];
  int cov_status_lock[2];
  int cov_status_poison[2];
  int cov_status_owned[2];
  int cov_commit_count_nonzero = 0;
  int cov_stall_reload = 0;
  int cov_stall_max = 0;
  int cov_stall_other = 0;
  int cov_shadow_differs = 0;
  int cov_shadow_poisoned = 0;

  function automatic void model_reset();
    m_active = reset_set();
    m_shadow = reset_set();
    m_poison = 1'b0;
    m_count = '0;
    m_in_valid = 1'b0;
    m_rec_v = 1'b0;
    m_locked_retry = 1'b0;
    m_accept_en = 1'b0;
  endfunction

  function automatic logic model_ready_formula();
    return m_accept_en && !m_rec_v && !(m_in_valid && makes_record(m_in_word));
  endfunction

  // Coverage of the bits outside each field, for a word rejected with code 2.
  function automatic void cover_bad_value(input logic [31:0] word);
    logic [ 7:0] index;
    logic [23:0] value;
    index = word[CFG_INDEX_MSB:CFG_INDEX_LSB];
    value = word[CFG_VALUE_MSB:CFG_VALUE_LSB];
    if (index[CFG_READ_BIT]) cov_out_read++;
    else if (index < CFG_THRESHOLD) begin
      if (value[23:16] != 8'h0) cov_out_bank_high++;
      if ((value[15:0] & ~bank_mask(int'(index[3:0]))) != 16'h0) cov_out_bank_partial++;
    end else if (index == CFG_THRESHOLD) cov_out_thr++;
    else if (index == CFG_COMMIT) cov_out_commit++;
    else if (index == CFG_DISCARD) cov_out_discard++;
  endfunction

  // The value a READ returns, from the set it names or the read-only field.
  function automatic logic [19:0] read_value(input logic [6:0] tag, input guard_in_t guard_in,
                                             input logic lock);
    logic [5:0] field;
    field = tag[5:0];
    if (field == FIELD_STATUS) return status_value(guard_in, lock, m_poison);
    if (field == FIELD_COMMIT_COUNT) return m_count;
    if (field == FIELD_STALL_COUNT) return guard_in.count;
    if (tag[SPEC_SHADOW_BIT]) return field_value(m_shadow, field);
    return field_value(m_active, field);
  endfunction

  function automatic void cover_read(input logic [6:0] tag, input guard_in_t guard_in,
                                     input logic lock);
    logic [5:0] field;
    field = tag[5:0];
    cov_read_field[tag]++;
    if (field == FIELD_STATUS) begin
      cov_status_state[guard_in.state]++;
      cov_status_lock[lock]++;
      cov_status_poison[m_poison]++;
      cov_status_owned[guard_in.owned]++;
    end else if (field == FIELD_COMMIT_COUNT) begin
      if (m_count != 20'd0) cov_commit_count_nonzero++;
    end else if (field == FIELD_STALL_COUNT) begin
      if (guard_in.count == STALL_RELOAD) cov_stall_reload++;
      else if (guard_in.count == STALL_COUNT_MAX) cov_stall_max++;
      else cov_stall_other++;
    end else if (tag[SPEC_SHADOW_BIT]) begin
      if (field_value(m_shadow, field) != field_value(m_active, field)) cov_shadow_differs++;
      if (m_poison) cov_shadow_poisoned++;
    end
  endfunction

  // Edge h + 1 of a word taken at edge h; lock and the guard inputs are those
  // of the cycle before.
  function automatic apply_t model_apply(input logic [31:0] word, input logic lock,
                                         input guard_in_t guard_in);
    apply_t        result;
    logic   [ 7:0] index;
    logic   [23:0] value;
    logic   [19:0] code;
    int            bank;
    int            pin;
    result = '0;
    index  = word[CFG_INDEX_MSB:CFG_INDEX_LSB];
    value  = word[CFG_VALUE_MSB:CFG_VALUE_LSB];
    bank   = int'(index[3:0]);
    code   = word_error(word);
    if (code != 20'd0) begin
      // Rejected: shadow kept, poisoned.
      m_poison = 1'b1;
      cov_code[code]++;
      if (code == CFG_ERR_BAD_VALUE) cover_bad_value(word);
      if (code == CFG_ERR_THRESHOLD_LOW && value[19:0] == 20'd63) cov_thr63++;
      if (code == CFG_ERR_THRESHOLD_LOW && value[19:0] == 20'd0) cov_thr0++;
      result.has_record = 1'b1;
      result.record = error_record(index, code);
      return result;
    end
    if (index[SPEC_READ_BIT]) begin
      // READ neither changes nor poisons anything.
      cover_read(index[6:0], guard_in, lock);
      result.has_record = 1'b1;
      result.record = make_record(EVT_READBACK, index[6:0], read_value(index[6:0], guard_in, lock));
      return result;
    end
    if (index < CFG_THRESHOLD) begin
      for (int bit_index = 0; bit_index < CFG_BANK_WIDTH; bit_index++) begin
        pin = bank * CFG_BANK_WIDTH + bit_index;
        if (pin < N_BIDIR) begin
          if (index < CFG_SAFE_OE_BASE) m_shadow.o[pin] = value[bit_index];
          else m_shadow.oe[pin] = value[bit_index];
        end
      end
      return result;
    end
    if (index == CFG_THRESHOLD) begin
      m_shadow.threshold = value[19:0];
      return result;
    end
    if (index == CFG_DISCARD) begin
      if (m_poison) cov_poison_discard++;
      m_shadow = m_active;
      m_poison = 1'b0;
      return result;
    end
    // COMMIT: poisoned is checked before locked, in the error table's order.
    result.has_record = 1'b1;
    if (m_poison) begin
      cov_code[CFG_ERR_POISONED]++;
      cov_poison_commit++;
      if (lock) cov_poison_locked_commit++;
      m_shadow = m_active;
      m_poison = 1'b0;
      result.record = error_record(index, CFG_ERR_POISONED);
      return result;
    end
    if (lock) begin
      cov_code[CFG_ERR_LOCKED]++;
      m_locked_retry = 1'b1;
      result.record  = error_record(index, CFG_ERR_LOCKED);
      return result;
    end
    m_active = m_shadow;
    m_count  = m_count + 20'd1;
    cov_commits++;
    if (m_count == 20'd0) cov_wrap++;
    if (m_locked_retry) cov_locked_retry_landed++;
    m_locked_retry = 1'b0;
    if (m_active.threshold == STALL_MIN_THRESHOLD) cov_thr64_committed++;
    if (m_active.threshold == THRESHOLD_MAX) cov_thrmax_committed++;
    result.committed = 1'b1;
    result.record = make_record(EVT_COMMIT, 7'd0, m_count);
    return result;
  endfunction

  // ------------------------------------------------------------------ scoreboard and figures
  logic [31:0] expect_q[$];  // records made by the model, not yet taken from the DUT
  logic [31:0] got_q[$];  // records taken from the DUT, for directed checks
  logic [31:0] want_q[$];  // records a directed check expects, from the specification
  logic collect_got = 1'b1;
  logic [19:0] last_commit_value = '0;
  logic last_commit_seen = 1'b0;
  int records_taken = 0;

  logic lat_pending = 1'b0;
  longint lat_handshake_edge = 0;
  cfg_set_t lat_set;
  int lat_max = -1;
  int lat_min = 1 << 30;
  int lat_count = 0;

  int words_taken = 0;
  longint last_take_edge = 0;
  int free_offered = 0;
  int free_taken = 0;
  int ready_with_record = 0;

  task automatic score_record(input logic [31:0] record);
    logic [31:0] expected;
    records_taken++;
    if (collect_got) got_q.push_back(record);
    if (expect_q.size() == 0) begin
      fail($sformatf("record %08h taken with none expected (duplicate or spurious)", record));
      return;
    end
    expected = expect_q.pop_front();
    if (record !== expected) fail($sformatf("record %08h taken, expected %08h", record, expected));
    if (record[EVT_TYPE_MSB:EVT_TYPE_LSB] == EVT_COMMIT) begin
      if (last_commit_seen && last_commit_value == COMMIT_COUNT_MAX &&
          record[EVT_VALUE_MSB:EVT_VALUE_LSB] != 20'd0)
        fail("COMMIT after count 0xFFFFF does not carry 0");
      last_commit_value = record[EVT_VALUE_MSB:EVT_VALUE_LSB];
      last_commit_seen  = 1'b1;
    end
  endtask

  // Outputs during the cycle that ends at this edge reflect the previous edge.
  // Ready follows the formula in every cycle: in the first rst_sys cycle no
  // edge has sampled the reset yet, so accept_enable is still set; in later
  // rst_sys cycles and the first cycle after release it is clear.
  task automatic compare_outputs();
    logic  expect_ready;
    string where;
    expect_ready = model_ready_formula();
    if (rst_sys && !m_last_edge_reset && s_cfg_ready === 1'b1) first_reset_cycle_ready_high++;
    if (s_cfg_ready !== expect_ready) begin
      where = "";
      if (!rst_sys && m_last_edge_reset) begin
        ready_wrong_after_reset++;
        where = ", first cycle after rst_sys";
      end else if (rst_sys && !m_last_edge_reset) begin
        where = ", first rst_sys cycle";
      end
      fail($sformatf(
           "s_cfg_ready=%b expected %b (accept %b, record %b, input %b word %08h, rst_sys %b%s)",
           s_cfg_ready,
           expect_ready,
           m_accept_en,
           m_rec_v,
           m_in_valid,
           m_in_word,
           rst_sys,
           where
           ));
    end
    if (m_rec_valid !== m_rec_v)
      fail($sformatf("m_rec_valid=%b expected %b", m_rec_valid, m_rec_v));
    else if (m_rec_v && m_rec_data !== m_rec_d)
      fail($sformatf("m_rec_data=%08h expected %08h", m_rec_data, m_rec_d));
    if (safe_o !== m_active.o) fail($sformatf("safe_o=%h expected %h", safe_o, m_active.o));
    if (safe_oe !== m_active.oe) fail($sformatf("safe_oe=%h expected %h", safe_oe, m_active.oe));
    if (stall_threshold !== m_active.threshold)
      fail($sformatf("stall_threshold=%0d expected %0d", stall_threshold, m_active.threshold));
  endtask

  // Commit latency from the s_cfg handshake to the active outputs showing the
  // committed set, measured on the DUT's outputs.
  task automatic measure_latency();
    int latency;
    if (!lat_pending) return;
    latency = int'((edges - 1) - lat_handshake_edge);
    if (safe_o === lat_set.o && safe_oe === lat_set.oe && stall_threshold === lat_set.threshold)
    begin
      lat_pending = 1'b0;
    end else if (latency >= LATENCY_GIVE_UP) begin
      lat_pending = 1'b0;
      fail($sformatf("committed set not on the outputs %0d cycles after the handshake", latency));
    end else begin
      return;
    end
    lat_count++;
    if (latency > lat_max) lat_max = latency;
    if (latency < lat_min) lat_min = latency;
  endtask

  // ------------------------------------------------------------------ source and sink
  logic [31:0] src_q[$];
  logic src_busy = 1'b0;
  logic [31:0] src_word = '0;
  // Bad input: a source outside the system reset keeps valid and its word
  // through rst_sys and takes a handshake on a reset edge as delivered.
  logic src_hold_reset = 1'b0;
  logic src_word_saw_reset = 1'b0;
  int void_log_left = 8;
  int src_gap_pct = 0;
  int src_dropped = 0;
  int auto_commits_left = 0;
  int rst_request = 0;
  int ready_mode = READY_ALWAYS;
  int ready_pct = 50;
  int lock_mode = LOCK_LOW;
  int status_mode = STATUS_RANDOM;
  logic [1:0] hold_state = GUARD_IDLE;
  logic hold_owned = 1'b0;
  logic [19:0] hold_count = STALL_RELOAD;
  // STATUS_RANDOM: the counter reloads, counts or jumps, as a guard's would.
  int count_reload_odds = 40;
  int status_change_odds = 8;

  function automatic guard_in_t current_guard_in();
    guard_in_t guard_in;
    guard_in.state = guard_state;
    guard_in.owned = guard_owned;
    guard_in.count = stall_count;
    return guard_in;
  endfunction

  always @(posedge clk_sys) begin
    apply_t result;
    logic   word_taken;
    logic   word_void;
    logic   rec_taken;
    edges++;
    if (edges > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d clk_sys cycles", edges);
    if (m_known) compare_outputs();
    measure_latency();
    word_taken = s_cfg_valid && s_cfg_ready && !rst_sys;
    // A handshake on an edge that samples rst_sys is void: the word is discarded.
    word_void  = s_cfg_valid && s_cfg_ready && rst_sys;
    rec_taken  = m_rec_valid && m_rec_ready && !rst_sys;
    if (m_known && word_void) begin
      cov_void_handshakes++;
      if (makes_record(s_cfg_data)) cov_void_record_words++;
      else cov_void_plain_words++;
      if (void_log_left > 0) begin
        void_log_left--;
        $display("NOTE cycle=%0d word %08h handed over on a rst_sys edge (void)", edges,
                 s_cfg_data);
      end
    end
    if (rst_sys && s_cfg_valid && src_busy) src_word_saw_reset = 1'b1;
    if (m_rec_valid && s_cfg_ready) ready_with_record++;
    if (m_known && !rst_sys && m_rec_v && !s_cfg_ready) cov_ready_low_record_wait++;
    if (m_known && !rst_sys && s_cfg_valid && model_ready_formula()) begin
      free_offered++;
      if (word_taken) free_taken++;
    end
    if (rec_taken) score_record(m_rec_data);
    if (rst_sys) begin
      if (m_known && !m_last_edge_reset) begin
        cov_resets++;
        if (m_rec_v) cov_reset_rec_pending++;
        if (m_in_valid) cov_reset_word_in_input++;
        if (m_poison) cov_reset_poisoned++;
        if (m_shadow != m_active) cov_reset_shadow_dirty++;
      end
      model_reset();
      expect_q.delete();
      lat_pending = 1'b0;
      last_commit_seen = 1'b0;
      m_known = 1'b1;
      m_last_edge_reset = 1'b1;
    end else begin
      m_last_edge_reset = 1'b0;
      m_accept_en = 1'b1;
      if (m_known) begin
        if (m_rec_v && m_rec_ready) m_rec_v = 1'b0;
        if (m_in_valid) begin
          cfg_set_t active_before_apply;
          active_before_apply = m_active;
          result = model_apply(m_in_word, cfg_lock, current_guard_in());
          if (result.has_record) begin
            if (m_rec_v) fail("TB: model record register overrun");
            m_rec_v = 1'b1;
            m_rec_d = result.record;
            expect_q.push_back(result.record);
          end
          if (result.committed && m_active != active_before_apply) begin
            lat_pending = 1'b1;
            lat_handshake_edge = m_in_edge;
            lat_set = m_active;
          end
          m_in_valid = 1'b0;
        end
        if (word_taken) begin
          m_in_valid = 1'b1;
          m_in_word  = s_cfg_data;
          m_in_edge  = edges;
          cov_index[s_cfg_data[CFG_INDEX_MSB:CFG_INDEX_LSB]]++;
        end
      end
    end
    if (word_taken) begin
      src_busy = 1'b0;
      words_taken++;
      last_take_edge = edges;
      if (src_word_saw_reset) cov_held_taken_after_reset++;
      src_word_saw_reset = 1'b0;
    end
    if (word_void) begin
      src_busy = 1'b0;
      src_word_saw_reset = 1'b0;
    end
  end

  // Inputs change on the falling edge. The source holds valid and data until
  // the handshake, puts junk on the data bus while idle, and drops its word
  // when the system reset takes it too, unless it holds through the reset.
  always @(negedge clk_sys) begin
    if (rst_request > 0) begin
      rst_sys = 1'b1;
      rst_request--;
    end else begin
      rst_sys = 1'b0;
    end
    if (rst_sys && !src_hold_reset) begin
      if (src_busy) src_dropped++;
      src_busy = 1'b0;
      src_word_saw_reset = 1'b0;
      s_cfg_valid = 1'b0;
      s_cfg_data = $urandom;
    end else if (src_busy) begin
      s_cfg_valid = 1'b1;
      s_cfg_data  = src_word;
    end else if (src_q.size() != 0 && $urandom_range(0, 99) >= src_gap_pct) begin
      src_word = src_q.pop_front();
      src_busy = 1'b1;
      src_word_saw_reset = 1'b0;
      s_cfg_valid = 1'b1;
      s_cfg_data = src_word;
    end else if (src_q.size() == 0 && auto_commits_left > 0) begin
      auto_commits_left--;
      src_word = WORD_COMMIT;
      src_busy = 1'b1;
      src_word_saw_reset = 1'b0;
      s_cfg_valid = 1'b1;
      s_cfg_data = src_word;
    end else begin
      s_cfg_valid = 1'b0;
      s_cfg_data  = $urandom;
    end
    case (ready_mode)
      READY_ALWAYS: m_rec_ready = 1'b1;
      READY_NEVER: m_rec_ready = 1'b0;
      default: m_rec_ready = ($urandom_range(0, 99) < ready_pct);
    endcase
    case (status_mode)
      STATUS_HOLD: begin
        guard_state = hold_state;
        guard_owned = hold_owned;
        stall_count = hold_count;
      end
      STATUS_EDGES: begin
        // Each cycle's own number: a READ shows which cycle it sampled.
        guard_state = 2'(edges);
        guard_owned = edges[2];
        stall_count = 20'(edges);
      end
      default: begin
        if ($urandom_range(0, status_change_odds - 1) == 0) guard_state = 2'($urandom);
        if ($urandom_range(0, status_change_odds - 1) == 0) guard_owned = 1'($urandom);
        case ($urandom_range(
            0, count_reload_odds - 1
        ))
          0: stall_count = STALL_RELOAD;
          1: stall_count = 20'($urandom);
          2: stall_count = STALL_COUNT_MAX - 20'($urandom_range(0, 4));
          default: if (stall_count != STALL_COUNT_MAX) stall_count = stall_count + 20'd1;
        endcase
      end
    endcase
    case (lock_mode)
      LOCK_LOW: cfg_lock = 1'b0;
      LOCK_HIGH: cfg_lock = 1'b1;
      LOCK_FROM_GUARD: cfg_lock = guard_owned || (guard_state != GUARD_IDLE);
      default: cfg_lock = ($urandom_range(0, 1) != 0);
    endcase
  end

  // ------------------------------------------------------------------ directed helpers
  // The test program acts just after a rising edge, when the model has settled.
  task automatic step();
    @(posedge clk_sys);
    #1;
  endtask

  task automatic step_n(input int cycles);
    for (int i = 0; i < cycles; i++) step();
  endtask

  task automatic send(input logic [31:0] word);
    src_q.push_back(word);
  endtask

  // Waits until every queued word has been applied and its record taken.
  task automatic drain(input string what);
    int waited;
    int limit;
    waited = 0;
    limit  = DRAIN_LIMIT + 4 * auto_commits_left;
    while ((src_q.size() != 0 || src_busy || auto_commits_left > 0 || m_in_valid || m_rec_v ||
            rst_request > 0 || rst_sys) && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit)
      fail($sformatf("%s: words or records still waiting after %0d cycles", what, waited));
    step();
  endtask

  // Waits until the number of words taken reaches a count.
  task automatic wait_taken(input int count, input string what);
    int waited;
    waited = 0;
    while (words_taken < count && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (words_taken < count) fail($sformatf("%s: word not taken after %0d cycles", what, waited));
  endtask

  task automatic sys_reset(input int cycles);
    rst_request = cycles;
    step();
    while (rst_request > 0 || rst_sys) step();
  endtask

  // Returns in the first cycle after rst_sys falls, just after the falling
  // edge, before any edge has sampled the release.
  task automatic wait_release();
    int waited;
    waited = 0;
    do begin
      @(negedge clk_sys);
      #1;
      waited++;
    end while ((rst_request > 0 || rst_sys) && waited < DRAIN_LIMIT);
    if (rst_sys) fail("rst_sys still high after the wait limit");
  endtask

  task automatic want(input logic [31:0] record);
    want_q.push_back(record);
  endtask

  task automatic begin_check();
    got_q.delete();
    want_q.delete();
  endtask

  task automatic end_check(input string what);
    drain(what);
    if (got_q.size() != want_q.size())
      fail($sformatf("%s: %0d records taken, %0d expected", what, got_q.size(), want_q.size()));
    for (int i = 0; i < got_q.size() && i < want_q.size(); i++) begin
      if (got_q[i] !== want_q[i])
        fail($sformatf("%s: record %0d is %08h, expected %08h", what, i, got_q[i], want_q[i]));
    end
    got_q.delete();
    want_q.delete();
  endtask

  task automatic expect_active(input cfg_set_t expected, input string what);
    if (safe_o !== expected.o || safe_oe !== expected.oe || stall_threshold !== expected.threshold)
      fail($sformatf(
           "%s: active set %h/%h/%0d, expected %h/%h/%0d",
           what,
           safe_o,
           safe_oe,
           stall_threshold,
           expected.o,
           expected.oe,
           expected.threshold
           ));
  endtask

  function automatic logic [7:0] bank_index(input logic is_oe, input int bank);
    return (is_oe ? CFG_SAFE_OE_BASE : CFG_SAFE_O_BASE) + 8'(bank);
  endfunction

  function automatic logic [31:0] bank_word(input logic is_oe, input int bank,
                                            input logic [23:0] value);
    return {bank_index(is_oe, bank), value};
  endfunction

  function automatic logic [31:0] threshold_word(input logic [23:0] value);
    return {CFG_THRESHOLD, value};
  endfunction

  function automatic logic [31:0] read_word(input logic [6:0] field);
    return {1'b1, field, 24'h0};
  endfunction

  function automatic cfg_set_t random_set();
    cfg_set_t set_value;
    for (int pin = 0; pin < N_BIDIR; pin++) begin
      set_value.o[pin]  = ($urandom_range(0, 1) != 0);
      set_value.oe[pin] = ($urandom_range(0, 1) != 0);
    end
    set_value.threshold = 20'($urandom_range(int'(STALL_MIN_THRESHOLD), int'(THRESHOLD_MAX)));
    return set_value;
  endfunction

  task automatic write_set(input cfg_set_t set_value);
    for (int bank = 0; bank < N_BANKS; bank++) begin
      send(bank_word(1'b0, bank, {8'h0, bank_bits(set_value.o, bank)}));
      send(bank_word(1'b1, bank, {8'h0, bank_bits(set_value.oe, bank)}));
    end
    send(threshold_word({4'h0, set_value.threshold}));
  endtask

  task automatic read_all(input cfg_set_t expected);
    for (int bank = 0; bank < N_BANKS; bank++) begin
      send(read_word(CFG_SAFE_O_BASE[6:0] + 7'(bank)));
      want(make_record(
           EVT_READBACK, CFG_SAFE_O_BASE[6:0] + 7'(bank), {4'h0, bank_bits(expected.o, bank)}));
      send(read_word(CFG_SAFE_OE_BASE[6:0] + 7'(bank)));
      want(make_record(
           EVT_READBACK, CFG_SAFE_OE_BASE[6:0] + 7'(bank), {4'h0, bank_bits(expected.oe, bank)}));
    end
    send(read_word(CFG_THRESHOLD[6:0]));
    want(make_record(EVT_READBACK, CFG_THRESHOLD[6:0], expected.threshold));
  endtask

  // The same through shadow READs (0xC0 + field, tag 0x40 + field).
  task automatic read_all_shadow(input cfg_set_t expected);
    logic [6:0] tag;
    for (int bank = 0; bank < N_BANKS; bank++) begin
      tag = 7'h40 + CFG_SAFE_O_BASE[6:0] + 7'(bank);
      send(read_word(tag));
      want(make_record(EVT_READBACK, tag, {4'h0, bank_bits(expected.o, bank)}));
      tag = 7'h40 + CFG_SAFE_OE_BASE[6:0] + 7'(bank);
      send(read_word(tag));
      want(make_record(EVT_READBACK, tag, {4'h0, bank_bits(expected.oe, bank)}));
    end
    tag = 7'h40 + 7'(FIELD_THRESHOLD);
    send(read_word(tag));
    want(make_record(EVT_READBACK, tag, expected.threshold));
  endtask

  // A STATUS READ with the guard inputs held: the value the specification
  // gives for them.
  task automatic read_status(input logic [1:0] state, input logic owned, input logic lock,
                             input logic poisoned);
    guard_in_t guard_in;
    guard_in.state = state;
    guard_in.owned = owned;
    guard_in.count = '0;
    send({READ_STATUS, 24'h0});
    want(make_record(EVT_READBACK, READ_STATUS[6:0], status_value(guard_in, lock, poisoned)));
  endtask

  // Commits a set with cfg_lock low; returns the count the COMMIT carries.
  task automatic commit_set(input cfg_set_t set_value, input string what);
    logic [19:0] count;
    drain(what);
    lock_mode = LOCK_LOW;
    count = m_count + 20'd1;
    begin_check();
    write_set(set_value);
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, count));
    read_all(set_value);
    read_all_shadow(set_value);
    send({READ_COMMIT_COUNT, 24'h0});
    want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], count));
    end_check(what);
    expect_active(set_value, what);
  endtask

  // ------------------------------------------------------------------ scenarios
  task automatic scenario_reset_values();
    begin_check();
    read_all(reset_set());
    read_all_shadow(reset_set());
    send({READ_COMMIT_COUNT, 24'h0});
    want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], 20'd0));
    end_check("READ after power-up reset");
    expect_active(reset_set(), "active set after power-up reset");
  endtask

  // Every index with value 0 and with a random value: writes, COMMIT, DISCARD,
  // unknown indices, banks beyond N_BIDIR and READ of every field number.
  task automatic scenario_index_sweep();
    lock_mode   = LOCK_RANDOM;
    ready_mode  = READY_RANDOM;
    src_gap_pct = 30;
    for (int index = 0; index < 256; index++) begin
      send({8'(index), 24'h0});
      send({8'(index), 24'($urandom)});
      if (index % 16 == 15) send(WORD_DISCARD);
    end
    drain("index sweep");
    // Direct check of the bad-index rule with value 0 on every index.
    lock_mode   = LOCK_LOW;
    ready_mode  = READY_ALWAYS;
    src_gap_pct = 0;
    begin_check();
    for (int index = 0; index < 256; index++) begin
      logic [7:0] index_byte;
      logic       known;
      index_byte = 8'(index);
      if (index_byte[SPEC_READ_BIT]) known = read_field_known(index_byte[6:0]);
      else if (index_byte < CFG_THRESHOLD) known = int'(index_byte[3:0]) < N_BANKS;
      else
        known = index_byte == CFG_THRESHOLD || index_byte == CFG_COMMIT ||
          index_byte == CFG_DISCARD;
      if (!known) begin
        send({index_byte, 24'h0});
        want(error_record(index_byte, CFG_ERR_BAD_INDEX));
      end
    end
    // Bad index takes precedence over bad value.
    send({CFG_SAFE_O_BASE + 8'(N_BANKS), 24'hFF_FFFF});
    want(error_record(CFG_SAFE_O_BASE + 8'(N_BANKS), CFG_ERR_BAD_INDEX));
    send({SHADOW_READ_BASE + 8'(N_BANKS), 24'h00_0001});
    want(error_record(SHADOW_READ_BASE + 8'(N_BANKS), CFG_ERR_BAD_INDEX));
    for (int field = 0; field < 3; field++) begin
      // Writes to the read-only fields and shadow READs of them.
      send({8'(FIELD_STATUS) + 8'(field), 24'($urandom)});
      want(error_record(8'(FIELD_STATUS) + 8'(field), CFG_ERR_BAD_INDEX));
      send({SHADOW_READ_BASE + 8'(FIELD_STATUS) + 8'(field), 24'h0});
      want(error_record(SHADOW_READ_BASE + 8'(FIELD_STATUS) + 8'(field), CFG_ERR_BAD_INDEX));
      send({SHADOW_READ_BASE + 8'(FIELD_STATUS) + 8'(field), 24'h80_0001});
      want(error_record(SHADOW_READ_BASE + 8'(FIELD_STATUS) + 8'(field), CFG_ERR_BAD_INDEX));
    end
    // A shadow READ of a known field with a nonzero value: bad value.
    send({SHADOW_READ_BASE, 24'h00_0001});
    want(error_record(SHADOW_READ_BASE, CFG_ERR_BAD_VALUE));
    send({READ_STALL_COUNT, 24'h10_0000});
    want(error_record(READ_STALL_COUNT, CFG_ERR_BAD_VALUE));
    send(WORD_DISCARD);
    end_check("bad index on every unknown index");
  endtask

  task automatic scenario_thresholds();
    cfg_set_t set_value;
    drain("thresholds");
    set_value = m_active;
    begin_check();
    send(threshold_word(24'd63));
    want(error_record(CFG_THRESHOLD, CFG_ERR_THRESHOLD_LOW));
    send(threshold_word(24'd0));
    want(error_record(CFG_THRESHOLD, CFG_ERR_THRESHOLD_LOW));
    // Bad value is checked before threshold low.
    send(threshold_word(24'h10_0010));
    want(error_record(CFG_THRESHOLD, CFG_ERR_BAD_VALUE));
    send(threshold_word(24'h80_0040));
    want(error_record(CFG_THRESHOLD, CFG_ERR_BAD_VALUE));
    send(WORD_DISCARD);
    end_check("threshold low and bad value");
    expect_active(set_value, "active set after rejected thresholds");
    set_value.threshold = STALL_MIN_THRESHOLD;
    commit_set(set_value, "threshold 64");
    set_value.threshold = THRESHOLD_MAX;
    commit_set(set_value, "threshold max");
    set_value.threshold = 20'd65;
    commit_set(set_value, "threshold 65");
  endtask

  // Nonzero bits outside each field: code 2, shadow kept.
  task automatic scenario_outside_bits();
    cfg_set_t active_before;
    cfg_set_t shadow_set;
    logic [15:0] pin_mask;
    drain("outside bits");
    active_before = m_active;
    shadow_set = random_set();
    lock_mode = LOCK_LOW;
    ready_mode = READY_RANDOM;
    begin_check();
    write_set(shadow_set);
    for (int bank = 0; bank < N_BANKS; bank++) begin
      pin_mask = bank_mask(bank);
      for (int bit_index = 16; bit_index < 24; bit_index++) begin
        for (int is_oe = 0; is_oe < 2; is_oe++) begin
          send(bank_word(is_oe != 0, bank, (24'd1 << bit_index) | {8'h0, 16'($urandom) & pin_mask}
               ));
          want(error_record(bank_index(is_oe != 0, bank), CFG_ERR_BAD_VALUE));
        end
      end
      for (int bit_index = 0; bit_index < 16; bit_index++) begin
        if (!pin_mask[bit_index]) begin
          send(bank_word(1'b0, bank, 24'd1 << bit_index));
          want(error_record(bank_index(1'b0, bank), CFG_ERR_BAD_VALUE));
          send(bank_word(1'b1, bank, 24'd1 << bit_index));
          want(error_record(bank_index(1'b1, bank), CFG_ERR_BAD_VALUE));
        end
      end
    end
    for (int bit_index = 20; bit_index < 24; bit_index++) begin
      send(threshold_word((24'd1 << bit_index) | 24'd100));
      want(error_record(CFG_THRESHOLD, CFG_ERR_BAD_VALUE));
    end
    for (int bit_index = 0; bit_index < 24; bit_index++) begin
      send({CFG_COMMIT, 24'd1 << bit_index});
      want(error_record(CFG_COMMIT, CFG_ERR_BAD_VALUE));
      send({CFG_DISCARD, 24'd1 << bit_index});
      want(error_record(CFG_DISCARD, CFG_ERR_BAD_VALUE));
      send({1'b1, CFG_THRESHOLD[6:0], 24'd1 << bit_index});
      want(error_record({1'b1, CFG_THRESHOLD[6:0]}, CFG_ERR_BAD_VALUE));
      send({1'b1, CFG_SAFE_OE_BASE[6:0] + 7'(N_BANKS - 1), 24'd1 << bit_index});
      want(error_record({1'b1, CFG_SAFE_OE_BASE[6:0] + 7'(N_BANKS - 1)}, CFG_ERR_BAD_VALUE));
    end
    // Poisoned: the COMMIT is refused and the shadow reloads from the active set.
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_POISONED));
    read_all(active_before);
    end_check("bits outside each field");
    expect_active(active_before, "active set after outside-bit words");
    ready_mode = READY_ALWAYS;
  endtask

  // Poison then COMMIT: refused with code 5, shadow reloaded, poison cleared.
  task automatic scenario_poison_commit();
    cfg_set_t set_a;
    cfg_set_t set_b;
    logic [19:0] count;
    set_a = random_set();
    set_b = random_set();
    commit_set(set_a, "poison commit: set A");
    count = m_count;
    begin_check();
    write_set(set_b);
    send({8'h30, 24'h0});
    want(error_record(8'h30, CFG_ERR_BAD_INDEX));
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_POISONED));
    end_check("poison then COMMIT");
    expect_active(set_a, "poison then COMMIT: active kept");
    begin_check();
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, count + 20'd1));
    read_all(set_a);
    end_check("COMMIT after a poisoned COMMIT (shadow reloaded, poison cleared)");
    expect_active(set_a, "poison then COMMIT: shadow was reloaded from the active set");
    // Poisoned and locked: code 5 takes precedence and clears the poison, so
    // the next locked COMMIT reports locked.
    begin_check();
    write_set(set_b);
    send(threshold_word(24'd10));
    want(error_record(CFG_THRESHOLD, CFG_ERR_THRESHOLD_LOW));
    end_check("poison before a locked COMMIT");
    lock_mode = LOCK_HIGH;
    begin_check();
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_POISONED));
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_LOCKED));
    end_check("poisoned COMMIT while locked");
    lock_mode = LOCK_LOW;
    begin_check();
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, count + 20'd2));
    end_check("COMMIT after poisoned and locked refusals");
    expect_active(set_a, "poisoned while locked: shadow was reloaded");
  endtask

  task automatic scenario_poison_discard();
    cfg_set_t set_a;
    cfg_set_t set_b;
    logic [19:0] count;
    set_a = random_set();
    set_b = random_set();
    commit_set(set_a, "discard: set A");
    count = m_count;
    begin_check();
    write_set(set_b);
    send({8'h7F, 24'h0});
    want(error_record(8'h7F, CFG_ERR_BAD_INDEX));
    send(WORD_DISCARD);
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, count + 20'd1));
    end_check("poison then DISCARD then COMMIT");
    expect_active(set_a, "poison then DISCARD: shadow reloaded");
    begin_check();
    write_set(set_b);
    send(WORD_DISCARD);
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, count + 20'd2));
    end_check("DISCARD without poison");
    expect_active(set_a, "DISCARD: shadow reloaded");
  endtask

  // COMMIT while cfg_lock: refused, shadow kept, no poison; the retry lands.
  task automatic scenario_locked_commit();
    cfg_set_t set_a;
    cfg_set_t set_b;
    logic [19:0] count;
    set_a = random_set();
    set_b = random_set();
    commit_set(set_a, "locked: set A");
    count = m_count;
    begin_check();
    write_set(set_b);
    end_check("locked: shadow writes");
    lock_mode = LOCK_HIGH;
    begin_check();
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_LOCKED));
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_LOCKED));
    read_all(set_a);
    end_check("COMMIT while cfg_lock");
    expect_active(set_a, "locked COMMIT: active kept");
    lock_mode = LOCK_LOW;
    begin_check();
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, count + 20'd1));
    read_all(set_b);
    end_check("retry after unlock");
    expect_active(set_b, "retry after unlock: shadow was kept");
  endtask

  // m_rec_ready held low: ready drops while a record waits, nothing is taken,
  // nothing is lost; then writes flow at one word a cycle.
  task automatic scenario_back_pressure();
    int taken_before;
    int ready_high;
    cfg_set_t set_value;
    logic [31:0] first_word[3];
    logic [31:0] first_record[3];
    drain("back-pressure");
    set_value = m_active;
    first_word[0] = read_word(CFG_THRESHOLD[6:0]);
    first_record[0] = make_record(EVT_READBACK, CFG_THRESHOLD[6:0], set_value.threshold);
    first_word[1] = {8'h21, 24'h0};
    first_record[1] = error_record(8'h21, CFG_ERR_BAD_INDEX);
    first_word[2] = WORD_COMMIT;
    first_record[2] = error_record(CFG_COMMIT, CFG_ERR_POISONED);
    for (int kind = 0; kind < 3; kind++) begin
      ready_mode = READY_NEVER;
      begin_check();
      taken_before = words_taken;
      send(first_word[kind]);
      want(first_record[kind]);
      wait_taken(taken_before + 1, "back-pressure: first word");
      // Taken at the last edge; its record enters the record register at the next.
      for (int i = 0; i < 4; i++) send(bank_word(1'b0, 0, 24'h0));
      taken_before = words_taken;
      ready_high   = 0;
      for (int i = 0; i < HOLD_CYCLES; i++) begin
        step();
        if (s_cfg_ready !== 1'b0) ready_high++;
        if (m_rec_valid !== 1'b1) fail("back-pressure: no record waiting while m_rec_ready low");
      end
      if (ready_high != 0)
        fail($sformatf(
             "back-pressure: s_cfg_ready high %0d cycles while a record waited", ready_high));
      if (words_taken != taken_before)
        fail($sformatf(
             "back-pressure: %0d words taken while a record waited", words_taken - taken_before));
      ready_mode = READY_ALWAYS;
      end_check($sformatf("back-pressure kind %0d", kind));
    end
    begin_check();
    send(WORD_DISCARD);
    end_check("back-pressure: discard");
    // Random sink back-pressure on a mix of words.
    ready_mode = READY_RANDOM;
    ready_pct  = 20;
    for (int i = 0; i < 200; i++) send(random_word());
    drain("random sink back-pressure");
    ready_mode = READY_ALWAYS;
  endtask

  int burst_cycles = 0;
  int read_burst_cycles = 0;

  // One word a cycle when no record waits, and a READ every three cycles.
  task automatic scenario_throughput();
    longint first_edge;
    int taken_start;
    drain("throughput");
    ready_mode  = READY_ALWAYS;
    src_gap_pct = 0;
    taken_start = words_taken;
    for (int i = 0; i < BURST_WORDS; i++) begin
      send(bank_word(
           i % 2 != 0, (i / 2) % N_BANKS, {8'h0, 16'($urandom) & bank_mask((i / 2) % N_BANKS)}));
    end
    wait_taken(taken_start + 1, "throughput: first word");
    first_edge = last_take_edge;
    wait_taken(taken_start + BURST_WORDS, "throughput: last word");
    burst_cycles = int'(last_take_edge - first_edge) + 1;
    if (burst_cycles != BURST_WORDS)
      fail($sformatf("throughput: %0d write words took %0d cycles", BURST_WORDS, burst_cycles));
    drain("throughput burst");
    begin_check();
    taken_start = words_taken;
    for (int i = 0; i < READ_BURST_WORDS; i++) begin
      send(read_word(CFG_THRESHOLD[6:0]));
      want(make_record(EVT_READBACK, CFG_THRESHOLD[6:0], m_active.threshold));
    end
    wait_taken(taken_start + 1, "READ burst: first word");
    first_edge = last_take_edge;
    wait_taken(taken_start + READ_BURST_WORDS, "READ burst: last word");
    read_burst_cycles = int'(last_take_edge - first_edge) + 1;
    end_check("READ burst");
    send(WORD_DISCARD);
    drain("throughput discard");
  endtask

  // rst_sys with the shadow dirty and poisoned, with a COMMIT in the input
  // register, and with a record waiting.
  task automatic scenario_resets();
    cfg_set_t set_b;
    set_b = random_set();
    drain("resets");
    lock_mode = LOCK_LOW;
    begin_check();
    write_set(set_b);
    send({8'h22, 24'h0});
    want(error_record(8'h22, CFG_ERR_BAD_INDEX));
    end_check("reset: dirty poisoned shadow");
    sys_reset($urandom_range(4, 10));
    expect_active(reset_set(), "active set after rst_sys");
    begin_check();
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, 20'd1));
    read_all(reset_set());
    end_check("COMMIT after rst_sys: shadow and count from reset");
    expect_active(reset_set(), "COMMIT after rst_sys");

    // A COMMIT taken at the edge before the reset edge is never applied.
    begin_check();
    write_set(set_b);
    end_check("reset: shadow for an interrupted COMMIT");
    send(WORD_COMMIT);
    while (src_q.size() != 0 || src_busy) step();
    rst_request = $urandom_range(4, 10);
    while (rst_request > 0 || rst_sys) step();
    step();
    if (m_rec_valid !== 1'b0) fail("reset: record after a COMMIT cut by rst_sys");
    expect_active(reset_set(), "COMMIT cut by rst_sys");
    begin_check();
    read_all(reset_set());
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, 20'd1));
    end_check("after a COMMIT cut by rst_sys");

    // A record waiting under back-pressure is cleared by rst_sys.
    ready_mode = READY_NEVER;
    begin_check();
    send(read_word(CFG_THRESHOLD[6:0]));
    step_n(6);
    if (m_rec_valid !== 1'b1) fail("reset: READ record not waiting");
    sys_reset($urandom_range(4, 10));
    ready_mode = READY_ALWAYS;
    step_n(4);
    end_check("reset with a record waiting: the record is cleared");
    if (s_cfg_ready !== 1'b1) fail("reset: s_cfg_ready low after rst_sys with nothing waiting");
  endtask

  // A source that holds valid and its word through rst_sys. With nothing
  // waiting, ready is high in the first rst_sys cycle (accept_enable is still
  // set), so the word is handed over on an edge that samples rst_sys: it is
  // void, and no record, shadow, active set or count may show it.
  task automatic scenario_void_word();
    logic [31:0] void_word[7];
    logic [19:0] other_threshold;
    int void_before;
    int taken_before;
    logic [6:0] held_field;
    longint release_edge;
    other_threshold = (STALL_CYCLES[19:0] == STALL_MIN_THRESHOLD) ? STALL_MIN_THRESHOLD + 20'd1 :
        STALL_MIN_THRESHOLD;
    void_word[0] = bank_word(1'b0, 0, {8'h0, ~bank_bits(RESET_SAFE_O, 0) & bank_mask(0)});
    void_word[1] = bank_word(
        1'b1, N_BANKS - 1, {8'h0, ~bank_bits(RESET_SAFE_OE, N_BANKS - 1) & bank_mask(N_BANKS - 1)});
    void_word[2] = threshold_word({4'h0, other_threshold});
    void_word[3] = WORD_COMMIT;
    void_word[4] = read_word(CFG_THRESHOLD[6:0]);
    void_word[5] = {8'h22, 24'h0};
    void_word[6] = WORD_DISCARD;
    drain("void word");
    lock_mode   = LOCK_LOW;
    ready_mode  = READY_ALWAYS;
    src_gap_pct = 0;
    for (int kind = 0; kind < 7; kind++) begin
      // A dirty shadow and a waiting-free record register before the reset.
      begin_check();
      write_set(random_set());
      end_check($sformatf("void word %0d: shadow before rst_sys", kind));
      src_hold_reset = 1'b1;
      void_before = cov_void_handshakes;
      taken_before = words_taken;
      begin_check();
      // Word and reset rise on the same falling edge; the next rising edge
      // samples both with ready high.
      send(void_word[kind]);
      rst_request = $urandom_range(4, 10);
      step();
      if (cov_void_handshakes != void_before + 1)
        fail($sformatf(
             "void word %08h: not handed over on the first rst_sys edge (%0d handshakes)",
             void_word[kind],
             cov_void_handshakes - void_before
             ));
      wait_release();
      release_edge = edges;
      if (s_cfg_ready !== 1'b0)
        fail($sformatf(
             "void word %08h: s_cfg_ready high in the first cycle after rst_sys", void_word[kind]));
      step();
      if (s_cfg_ready !== 1'b1)
        fail($sformatf(
             "void word %08h: s_cfg_ready low in the second cycle after rst_sys", void_word[kind]));
      src_hold_reset = 1'b0;
      step_n(4);
      if (m_rec_valid !== 1'b0)
        fail($sformatf("void word %08h: a record after rst_sys", void_word[kind]));
      if (words_taken != taken_before)
        fail($sformatf(
             "void word %08h: %0d words taken around rst_sys",
             void_word[kind],
             words_taken - taken_before
             ));
      expect_active(reset_set(), $sformatf("void word %08h: active set", void_word[kind]));
      // The shadow, the poison and the count are those of rst_sys.
      send(WORD_COMMIT);
      want(make_record(EVT_COMMIT, 7'd0, 20'd1));
      read_all(reset_set());
      end_check($sformatf("void word %08h: nothing of it after rst_sys", void_word[kind]));
      expect_active(reset_set(), $sformatf("void word %08h: COMMIT after rst_sys", void_word[kind]
                    ));
    end

    // With a record waiting, ready is low on the first rst_sys edge: the held
    // word crosses the reset untaken and is taken once, on the second edge
    // after release, when accept_enable is set again.
    ready_mode = READY_NEVER;
    begin_check();
    send(read_word(CFG_THRESHOLD[6:0]));
    step_n(6);
    if (m_rec_valid !== 1'b1) fail("held word: READ record not waiting");
    src_hold_reset = 1'b1;
    void_before = cov_void_handshakes;
    held_field = CFG_SAFE_OE_BASE[6:0] + 7'(N_BANKS - 1);
    send(read_word(held_field));
    want(make_record(EVT_READBACK, held_field, {4'h0, bank_bits(RESET_SAFE_OE, N_BANKS - 1)}));
    step_n(3);
    if (!src_busy || !s_cfg_valid) fail("held word: source not holding its word");
    rst_request = $urandom_range(4, 10);
    step();
    ready_mode = READY_ALWAYS;
    wait_release();
    release_edge = edges;
    if (cov_void_handshakes != void_before) fail("held word: handed over under rst_sys");
    if (!s_cfg_valid) fail("held word: source dropped its word");
    step_n(2);
    if (last_take_edge != release_edge + 2)
      fail($sformatf(
           "held word: taken at edge %0d, expected %0d (second edge after release)",
           last_take_edge,
           release_edge + 2
           ));
    src_hold_reset = 1'b0;
    end_check("held word: taken once after rst_sys");
  endtask

  // ------------------------------------------------------------------ shadow READ
  // The shadow read back after writes, a rejected word, a poisoned COMMIT,
  // DISCARD, a locked COMMIT, a COMMIT and rst_sys; shadow READs never
  // poison, so a COMMIT after them lands.
  task automatic scenario_shadow_reads();
    cfg_set_t set_a;
    cfg_set_t set_b;
    cfg_set_t set_c;
    logic [19:0] count;
    set_a = random_set();
    set_b = random_set();
    commit_set(set_a, "shadow: set A");
    count = m_count;
    status_mode = STATUS_RANDOM;
    lock_mode = LOCK_LOW;
    begin_check();
    write_set(set_b);
    read_all_shadow(set_b);
    read_all(set_a);
    end_check("shadow READ after writes");
    // One bank written: only that bank of the shadow differs.
    set_c = set_a;
    set_c.oe[0] = ~set_a.oe[0];
    begin_check();
    send(WORD_DISCARD);
    read_all_shadow(set_a);
    send(bank_word(1'b1, 0, {8'h0, bank_bits(set_c.oe, 0)}));
    read_all_shadow(set_c);
    end_check("shadow READ after DISCARD and one bank write");
    // A rejected word leaves the shadow as it was and poisons it.
    begin_check();
    write_set(set_b);
    send(threshold_word(24'd63));
    want(error_record(CFG_THRESHOLD, CFG_ERR_THRESHOLD_LOW));
    send(bank_word(1'b0, 0, 24'h01_0000));
    want(error_record(bank_index(1'b0, 0), CFG_ERR_BAD_VALUE));
    read_all_shadow(set_b);
    end_check("shadow READ after rejected words");
    // The poisoned COMMIT reloads the shadow from the active set.
    begin_check();
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_POISONED));
    read_all_shadow(set_a);
    end_check("shadow READ after a poisoned COMMIT");
    expect_active(set_a, "shadow: active kept after a poisoned COMMIT");
    // Poisoned, then DISCARD.
    begin_check();
    write_set(set_b);
    send({8'h33, 24'h0});
    want(error_record(8'h33, CFG_ERR_BAD_INDEX));
    read_all_shadow(set_b);
    send(WORD_DISCARD);
    read_all_shadow(set_a);
    end_check("shadow READ after poison and DISCARD");
    // A locked COMMIT keeps the shadow for the retry; the retry copies it.
    begin_check();
    write_set(set_b);
    end_check("shadow: writes before a locked COMMIT");
    lock_mode = LOCK_HIGH;
    begin_check();
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_LOCKED));
    read_all_shadow(set_b);
    read_all(set_a);
    end_check("shadow READ after a locked COMMIT");
    lock_mode = LOCK_LOW;
    begin_check();
    read_all_shadow(set_b);
    send(WORD_COMMIT);
    want(make_record(EVT_COMMIT, 7'd0, count + 20'd1));
    read_all_shadow(set_b);
    read_all(set_b);
    end_check("shadow READs do not poison; COMMIT after them lands");
    expect_active(set_b, "shadow: retry after unlock");
    // rst_sys reloads the shadow from the parameters.
    begin_check();
    write_set(set_a);
    end_check("shadow: writes before rst_sys");
    sys_reset($urandom_range(4, 10));
    begin_check();
    read_all_shadow(reset_set());
    send({READ_COMMIT_COUNT, 24'h0});
    want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], 20'd0));
    end_check("shadow READ after rst_sys");
  endtask

  // ------------------------------------------------------------------ STATUS and counts
  // STATUS for every guard state, owned level and lock, with and without
  // poison; the poison bit through READ (kept), DISCARD, a poisoned COMMIT
  // and rst_sys (cleared); the commit count through locked and poisoned
  // COMMITs; the stall counter at its reload value, its maximum and others.
  task automatic scenario_status_reads();
    logic [19:0] count;
    logic [19:0] stall_values[5];
    drain("status");
    status_mode = STATUS_HOLD;
    for (int poisoned = 0; poisoned < 2; poisoned++) begin
      begin_check();
      if (poisoned != 0) begin
        send({8'h31, 24'h0});
        want(error_record(8'h31, CFG_ERR_BAD_INDEX));
      end else begin
        send(WORD_DISCARD);
      end
      end_check("status: poison set up");
      for (int lock = 0; lock < 2; lock++) begin
        lock_mode = (lock != 0) ? LOCK_HIGH : LOCK_LOW;
        for (int state = 0; state < 4; state++) begin
          for (int owned = 0; owned < 2; owned++) begin
            hold_state = 2'(state);
            hold_owned = owned[0];
            step_n(2);
            begin_check();
            read_status(2'(state), owned[0], lock[0], poisoned[0]);
            end_check(
                $sformatf(
                "STATUS state=%0d owned=%0d lock=%0d poisoned=%0d", state, owned, lock, poisoned));
          end
        end
      end
    end
    // Poisoned from the loop above; cfg_lock as the guard makes it.
    lock_mode  = LOCK_FROM_GUARD;
    hold_state = GUARD_IDLE;
    hold_owned = 1'b0;
    step_n(2);
    begin_check();
    read_status(GUARD_IDLE, 1'b0, 1'b0, 1'b1);
    read_status(GUARD_IDLE, 1'b0, 1'b0, 1'b1);
    send(WORD_DISCARD);
    read_status(GUARD_IDLE, 1'b0, 1'b0, 1'b0);
    send({READ_STATUS, 24'h00_0100});
    want(error_record(READ_STATUS, CFG_ERR_BAD_VALUE));
    read_status(GUARD_IDLE, 1'b0, 1'b0, 1'b1);
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_POISONED));
    read_status(GUARD_IDLE, 1'b0, 1'b0, 1'b0);
    send({8'h32, 24'h0});
    want(error_record(8'h32, CFG_ERR_BAD_INDEX));
    end_check("STATUS poison bit through READ, DISCARD and a poisoned COMMIT");
    sys_reset($urandom_range(4, 10));
    begin_check();
    read_status(GUARD_IDLE, 1'b0, 1'b0, 1'b0);
    send({READ_COMMIT_COUNT, 24'h0});
    want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], 20'd0));
    end_check("STATUS and commit count after rst_sys");
    // cfg_lock from the guard inputs: ARMED and owned lock; IDLE unlocks.
    hold_state = GUARD_ARMED;
    hold_owned = 1'b1;
    step_n(2);
    begin_check();
    read_status(GUARD_ARMED, 1'b1, 1'b1, 1'b0);
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_LOCKED));
    read_status(GUARD_ARMED, 1'b1, 1'b1, 1'b0);
    send({READ_COMMIT_COUNT, 24'h0});
    want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], 20'd0));
    end_check("STATUS and commit count around a locked COMMIT");
    hold_state = GUARD_IDLE;
    hold_owned = 1'b0;
    step_n(2);
    count = 20'd0;
    begin_check();
    for (int commit = 0; commit < 3; commit++) begin
      count = count + 20'd1;
      send(WORD_COMMIT);
      want(make_record(EVT_COMMIT, 7'd0, count));
      send({READ_COMMIT_COUNT, 24'h0});
      want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], count));
    end
    send({8'h34, 24'h0});
    want(error_record(8'h34, CFG_ERR_BAD_INDEX));
    send(WORD_COMMIT);
    want(error_record(CFG_COMMIT, CFG_ERR_POISONED));
    send({READ_COMMIT_COUNT, 24'h0});
    want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], count));
    end_check("commit count READ after COMMITs and a poisoned COMMIT");
    stall_values[0] = STALL_RELOAD;
    stall_values[1] = STALL_COUNT_MAX;
    stall_values[2] = 20'd0;
    stall_values[3] = 20'h5_A5A5;
    stall_values[4] = 20'($urandom);
    for (int idx = 0; idx < 5; idx++) begin
      hold_count = stall_values[idx];
      step_n(2);
      begin_check();
      send({READ_STALL_COUNT, 24'h0});
      want(make_record(EVT_READBACK, READ_STALL_COUNT[6:0], stall_values[idx]));
      end_check($sformatf("stall counter READ at %05h", stall_values[idx]));
    end
    status_mode = STATUS_RANDOM;
    lock_mode   = LOCK_LOW;
  endtask

  // STATUS and the stall counter are sampled in the cycle the READ is
  // applied (edge h + 1): with the guard inputs showing each cycle's number
  // and cfg_lock following them, the record carries the number of the cycle
  // that ends at edge h + 1, the one driven after edge h.
  task automatic scenario_read_sampling();
    int taken_before;
    logic [19:0] expected;
    guard_in_t guard_in;
    drain("read sampling");
    status_mode = STATUS_EDGES;
    lock_mode   = LOCK_FROM_GUARD;
    ready_mode  = READY_ALWAYS;
    src_gap_pct = 0;
    for (int run = 0; run < 16; run++) begin
      begin_check();
      taken_before = words_taken;
      send({run[0] ? READ_STALL_COUNT : READ_STATUS, 24'h0});
      wait_taken(taken_before + 1, "read sampling");
      guard_in.state = 2'(last_take_edge);
      guard_in.owned = last_take_edge[2];
      guard_in.count = 20'(last_take_edge);
      if (run[0]) expected = guard_in.count;
      else
        expected = status_value(
            guard_in, guard_in.owned || (guard_in.state != GUARD_IDLE), m_poison
        );
      want(make_record(EVT_READBACK, run[0] ? READ_STALL_COUNT[6:0] : READ_STATUS[6:0], expected));
      end_check($sformatf(
                "%s sampled in the cycle the READ is applied", run[0] ? "stall counter" : "STATUS"
                ));
      step_n($urandom_range(0, 3));
    end
    status_mode = STATUS_RANDOM;
    lock_mode   = LOCK_LOW;
  endtask

  function automatic logic [31:0] random_word();
    int   pick;
    int   bank;
    logic is_oe;
    pick  = $urandom_range(0, 119);
    bank  = $urandom_range(0, N_BANKS - 1);
    is_oe = ($urandom_range(0, 1) != 0);
    if (pick < 30) return bank_word(is_oe, bank, {8'h0, 16'($urandom) & bank_mask(bank)});
    if (pick < 34) return threshold_word({4'h0, STALL_MIN_THRESHOLD});
    if (pick < 36) return threshold_word({4'h0, THRESHOLD_MAX});
    if (pick < 42)
      return threshold_word(24'($urandom_range(int'(STALL_MIN_THRESHOLD), int'(THRESHOLD_MAX))));
    if (pick < 56) return WORD_COMMIT;
    if (pick < 60) return WORD_DISCARD;
    if (pick < 64) return read_word(CFG_THRESHOLD[6:0]);
    if (pick < 70)
      return read_word((is_oe ? CFG_SAFE_OE_BASE[6:0] : CFG_SAFE_O_BASE[6:0]) + 7'(bank));
    if (pick < 75) return threshold_word(24'($urandom_range(0, 63)));
    if (pick < 80) return bank_word(is_oe, bank, 24'($urandom) | 24'h01_0000);
    if (pick < 83) return {CFG_COMMIT, 24'($urandom_range(1, 24'hFF_FFFF))};
    if (pick < 86 && N_BANKS < CFG_MAX_BANKS)
      return {bank_index(is_oe, $urandom_range(N_BANKS, CFG_MAX_BANKS - 1)), 24'h0};
    // The read-only fields, the shadow READ and their bad forms.
    if (pick < 90) return {READ_STATUS, 24'h0};
    if (pick < 92) return {READ_COMMIT_COUNT, 24'h0};
    if (pick < 95) return {READ_STALL_COUNT, 24'h0};
    if (pick < 99)
      return read_word(7'h40 + (is_oe ? CFG_SAFE_OE_BASE[6:0] : CFG_SAFE_O_BASE[6:0]) + 7'(bank));
    if (pick < 101) return read_word(7'h40 + 7'(FIELD_THRESHOLD));
    if (pick < 102) return {SHADOW_READ_BASE + 8'(FIELD_STATUS) + 8'($urandom_range(0, 2)), 24'h0};
    if (pick < 103) return {8'(FIELD_STATUS) + 8'($urandom_range(0, 2)), 24'($urandom)};
    if (pick < 104) return {READ_STATUS + 8'($urandom_range(0, 2)), 24'($urandom_range(1, 255))};
    if (pick < 106) return {1'b1, 7'($urandom), 24'h0};
    return $urandom;
  endfunction

  // Random words, lock, sink and gaps, with rst_sys at random points.
  task automatic scenario_random();
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      if (i % 500 == 0) begin
        drain("random: segment");
        ready_mode = $urandom_range(0, 2);
        ready_pct = $urandom_range(10, 90);
        lock_mode = $urandom_range(0, 3);
        status_mode = ($urandom_range(0, 3) == 0) ? STATUS_EDGES : STATUS_RANDOM;
        count_reload_odds = $urandom_range(4, 400);
        status_change_odds = $urandom_range(1, 20);
        src_gap_pct = $urandom_range(0, 60);
        src_hold_reset = ($urandom_range(0, 2) == 0);
        if (ready_mode == READY_NEVER) ready_mode = READY_RANDOM;
      end
      send(random_word());
      if ($urandom_range(0, RANDOM_RESET_ODDS - 1) == 0) begin
        step_n($urandom_range(0, 6));
        rst_request = $urandom_range(4, 10);
      end
      if (src_q.size() > 8) step_n(src_q.size() - 4);
    end
    ready_mode = READY_ALWAYS;
    lock_mode = LOCK_LOW;
    status_mode = STATUS_RANDOM;
    src_gap_pct = 0;
    src_hold_reset = 1'b0;
    drain("random");
  endtask

  // The 20-bit commit count wraps to 0.
  task automatic scenario_wrap();
    int taken_before;
    drain("wrap");
    sys_reset(4);
    ready_mode = READY_ALWAYS;
    lock_mode = LOCK_LOW;
    src_gap_pct = 0;
    collect_got = 1'b0;
    taken_before = records_taken;
    auto_commits_left = WRAP_COMMITS;
    drain("commit count wrap");
    collect_got = 1'b1;
    if (records_taken - taken_before != WRAP_COMMITS)
      fail($sformatf(
           "wrap: %0d COMMIT records for %0d COMMITs", records_taken - taken_before, WRAP_COMMITS));
    if (m_count != 20'(WRAP_COMMITS)) fail("TB: model count after the wrap run");
    begin_check();
    send({READ_COMMIT_COUNT, 24'h0});
    want(make_record(EVT_READBACK, READ_COMMIT_COUNT[6:0], 20'(WRAP_COMMITS)));
    end_check("commit count READ after the wrap");
  endtask

  // Codes typed from the specification, against the shared constants file.
  task automatic spec_constants_check();
    if (CFG_READ_BIT != SPEC_READ_BIT || CFG_SHADOW_BIT != SPEC_SHADOW_BIT ||
        CFG_THRESHOLD[5:0] != FIELD_THRESHOLD || CFG_STATUS[5:0] != FIELD_STATUS ||
        CFG_COMMIT_COUNT[5:0] != FIELD_COMMIT_COUNT || CFG_STALL_COUNT[5:0] != FIELD_STALL_COUNT)
      fail("config field codes in vox_scan_defs.vh differ from the specification");
    if (GUARD_INIT != 2'd0 || GUARD_IDLE != 2'd1 || GUARD_ARMED != 2'd2 || GUARD_TRIPPED != 2'd3)
      fail("guard state codes in vox_scan_defs.vh differ from the STATUS table");
    if (STATUS_CFG_LOCK_BIT != SPEC_STATUS_LOCK_BIT ||
        STATUS_POISONED_BIT != SPEC_STATUS_POISON_BIT ||
        STATUS_OWNED_BIT != SPEC_STATUS_OWNED_BIT || STATUS_GUARD_STATE_LSB != 0 ||
        STATUS_GUARD_STATE_MSB != 1)
      fail("STATUS bits in vox_scan_defs.vh differ from the specification");
  endtask

  // ------------------------------------------------------------------ main
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    spec_constants_check();
    for (int idx = 0; idx < 4; idx++) cov_status_state[idx] = 0;
    for (int idx = 0; idx < 2; idx++) begin
      cov_status_lock[idx]   = 0;
      cov_status_poison[idx] = 0;
      cov_status_owned[idx]  = 0;
    end
    // Power-up: rst_sys from time 0 for a random 4 to 10 cycles.
    rst_request = $urandom_range(3, 9);
    step_n(14);
    if (!m_known) fail("no reset edge seen at power-up");

    scenario_reset_values();
    scenario_index_sweep();
    commit_set(random_set(), "random set");
    scenario_thresholds();
    scenario_outside_bits();
    scenario_poison_commit();
    scenario_poison_discard();
    scenario_locked_commit();
    scenario_back_pressure();
    scenario_throughput();
    scenario_resets();
    scenario_void_word();
    scenario_shadow_reads();
    scenario_status_reads();
    scenario_read_sampling();
    scenario_random();
    scenario_wrap();
    scenario_random();
    drain("end");
    if (expect_q.size() != 0) fail($sformatf("%0d records never taken", expect_q.size()));

    $display("FIGURE commit_latency_cycles max=%0d target=%0d", lat_max, COMMIT_LATENCY_TARGET);
    $display("FIGURE cfg_words_per_cycle words=%0d cycles=%0d target=1", BURST_WORDS, burst_cycles);
    $display("FIGURE cfg_words_accepted_when_free taken=%0d offered=%0d", free_taken, free_offered);
    $display("FIGURE cfg_ready_high_with_record_waiting=%0d target=0", ready_with_record);
    $display("NOTE commit latency min=%0d measured=%0d; READ burst %0d words in %0d cycles",
             lat_min, lat_count, READ_BURST_WORDS, read_burst_cycles);
    $display("NOTE codes 1..5: %0d %0d %0d %0d %0d; commits=%0d wraps=%0d records=%0d words=%0d",
             cov_code[1], cov_code[2], cov_code[3], cov_code[4], cov_code[5], cov_commits,
             cov_wrap, records_taken, words_taken);
    $display("NOTE resets=%0d (record waiting %0d, word in input %0d, poisoned %0d, dirty %0d)",
             cov_resets, cov_reset_rec_pending, cov_reset_word_in_input, cov_reset_poisoned,
             cov_reset_shadow_dirty);
    $display(
        "NOTE words dropped by rst_sys at the source=%0d; ready high in a first rst_sys cycle=%0d",
        src_dropped, first_reset_cycle_ready_high);
    $display("NOTE s_cfg_ready wrong in the first cycle after rst_sys: %0d of %0d resets",
             ready_wrong_after_reset, cov_resets + 1);
    $display("NOTE void handshakes=%0d (record words %0d, others %0d); held through rst_sys=%0d",
             cov_void_handshakes, cov_void_record_words, cov_void_plain_words,
             cov_held_taken_after_reset);
    $display("NOTE STATUS READs by guard state %0d %0d %0d %0d", cov_status_state[0],
             cov_status_state[1], cov_status_state[2], cov_status_state[3]);
    $display("NOTE stall counter READs at 3=%0d max=%0d other=%0d", cov_stall_reload,
             cov_stall_max, cov_stall_other);
    $display("NOTE shadow READs differing from the active set=%0d, while poisoned=%0d",
             cov_shadow_differs, cov_shadow_poisoned);

    if (lat_count == 0) fail("no commit latency measured");
    if (lat_max > COMMIT_LATENCY_TARGET)
      fail($sformatf(
           "commit latency %0d cycles exceeds the target %0d", lat_max, COMMIT_LATENCY_TARGET));
    if (burst_cycles != BURST_WORDS) fail("write burst not at one word a cycle");
    if (free_taken != free_offered)
      fail($sformatf(
           "%0d words offered with no record waiting were not taken", free_offered - free_taken));
    if (ready_with_record != 0) fail("s_cfg_ready high while a record waited");
    for (int code = 1; code <= 5; code++)
    if (cov_code[code] == 0) fail($sformatf("error code %0d not covered", code));
    for (int index = 0; index < 256; index++)
    if (cov_index[index] == 0) fail($sformatf("index %02h never taken", index));
    for (int tag = 0; tag < N_FIELDS_MAX; tag++)
    if (read_field_known(7'(tag)) && cov_read_field[tag] == 0)
      fail($sformatf("READ with tag %02h not covered", tag));
    for (int state = 0; state < 4; state++)
    if (cov_status_state[state] == 0)
      fail($sformatf("STATUS READ with guard state %0d not covered", state));
    for (int level = 0; level < 2; level++) begin
      if (cov_status_lock[level] == 0)
        fail($sformatf("STATUS READ with cfg_lock %0d not covered", level));
      if (cov_status_poison[level] == 0)
        fail($sformatf("STATUS READ with poison %0d not covered", level));
      if (cov_status_owned[level] == 0)
        fail($sformatf("STATUS READ with owned %0d not covered", level));
    end
    if (cov_commit_count_nonzero == 0) fail("commit count READ of a nonzero count not covered");
    if (cov_stall_reload == 0 || cov_stall_max == 0 || cov_stall_other == 0)
      fail("stall counter READ at 3, at the maximum and at other values not all covered");
    if (cov_shadow_differs == 0) fail("shadow READ of a field that differs from the active set");
    if (cov_shadow_poisoned == 0) fail("shadow READ while poisoned not covered");
    if (cov_thr63 == 0) fail("threshold 63 not covered");
    if (cov_thr0 == 0) fail("threshold 0 not covered");
    if (cov_thr64_committed == 0) fail("threshold 64 commit not covered");
    if (cov_thrmax_committed == 0) fail("threshold max commit not covered");
    if (cov_out_bank_high == 0) fail("bank bits 23:16 not covered");
    if (N_BIDIR % CFG_BANK_WIDTH != 0 && cov_out_bank_partial == 0)
      fail("bank bits beyond N_BIDIR not covered");
    if (cov_out_thr == 0) fail("threshold bits 23:20 not covered");
    if (cov_out_commit == 0) fail("COMMIT value bits not covered");
    if (cov_out_discard == 0) fail("DISCARD value bits not covered");
    if (cov_out_read == 0) fail("READ value bits not covered");
    if (cov_poison_commit == 0) fail("poisoned COMMIT not covered");
    if (cov_poison_locked_commit == 0) fail("poisoned COMMIT while locked not covered");
    if (cov_poison_discard == 0) fail("DISCARD while poisoned not covered");
    if (cov_locked_retry_landed == 0) fail("COMMIT landing after a locked refusal not covered");
    if (cov_wrap == 0) fail("commit count wrap not covered");
    if (cov_reset_rec_pending == 0) fail("rst_sys with a record waiting not covered");
    if (cov_reset_word_in_input == 0) fail("rst_sys with a word in the input register not covered");
    if (cov_reset_poisoned == 0) fail("rst_sys while poisoned not covered");
    if (cov_reset_shadow_dirty == 0) fail("rst_sys with a dirty shadow not covered");
    if (cov_ready_low_record_wait == 0) fail("no cycle with a record waiting");
    if (first_reset_cycle_ready_high == 0) fail("no first rst_sys cycle with ready high");
    if (cov_void_record_words == 0)
      fail("void handshake of a word that makes a record not covered");
    if (cov_void_plain_words == 0) fail("void handshake of a write or DISCARD not covered");
    if (cov_held_taken_after_reset == 0)
      fail("word held through rst_sys and taken after not covered");

    if (errors == 0) begin
      $display("PASS tb_cfg_ctrl N_BIDIR=%0d seed=%0d cycles=%0d", N_BIDIR, seed, edges);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_cfg_ctrl N_BIDIR=%0d seed=%0d: %0d errors", N_BIDIR, seed, errors);
    end
  end

endmodule
