// Config front end shared by every vox block: the s_cfg input register and
// word decode, COMMIT, DISCARD, the poison, the reject checks in their order,
// the commit count and the record register (READBACK, COMMIT, CFG_ERROR).
// The block keeps its field table, shadow and active sets, commit rule and
// commands, and answers the front end's questions about the waiting word.

module vox_cfg_front #(
    parameter integer COMMIT_ACK = 0
) (
    input  wire        clk_sys,
    input  wire        rst_sys,
    input  wire        s_cfg_valid,
    output wire        s_cfg_ready,
    input  wire [31:0] s_cfg_data,
    output wire        word_valid,
    output wire [ 7:0] word_index,
    output wire [23:0] word_value,
    output wire        word_is_read,
    output wire        word_is_shadow,
    output wire [ 5:0] word_field,
    output wire        word_is_command,
    input  wire        field_ok,
    input  wire        value_ok,
    input  wire        value_low,
    input  wire [19:0] read_value,
    input  wire [19:0] refuse_code,
    input  wire        word_hold,
    output wire        word_ok,
    input  wire        commit_ack_valid,
    output wire        commit_ack_ready,
    output wire        write_en,
    output wire        commit_en,
    output wire        reload_en,
    output wire        command_en,
    output wire        poisoned,
    output wire [19:0] commit_count,
    output wire        m_rec_valid,
    input  wire        m_rec_ready,
    output wire [31:0] m_rec_data
);

  `include "vox_defs.vh"

  localparam integer TAG_WIDTH = EVT_TAG_MSB - EVT_TAG_LSB + 1;
  localparam integer RECORD_VALUE_WIDTH = EVT_VALUE_MSB - EVT_VALUE_LSB + 1;
  localparam integer FIELD_WIDTH = CFG_SHADOW_BIT;
  localparam [TAG_WIDTH-1:0] COMMIT_TAG = 0;
  localparam [RECORD_VALUE_WIDTH-1:0] COUNT_ONE = 1;
  // The COMMIT record waits for the block's acknowledge instead of being sent
  // when the COMMIT applies.
  localparam [0:0] COMMIT_LATE = (COMMIT_ACK != 0);

  generate
    if (COMMIT_ACK < 0 || COMMIT_ACK > 1) begin : g_bad_commit_ack
      vox_param_error_cfg_front_commit_ack_must_be_0_or_1 u_param_error ();
    end
  endgenerate

  // ------------------------------------------------------------ input register
  reg word_valid_reg;
  reg [31:0] word_reg;
  reg poison_reg;
  reg [RECORD_VALUE_WIDTH-1:0] commit_count_reg;
  reg rec_valid_reg;
  reg [31:0] rec_data_reg;
  // accept_en_reg holds ready low under rst_sys without a combinational path
  // from the reset net to the port.
  reg accept_en_reg;

  assign word_index = word_reg[CFG_INDEX_MSB:CFG_INDEX_LSB];
  assign word_value = word_reg[CFG_VALUE_MSB:CFG_VALUE_LSB];
  assign word_is_read = word_index[CFG_READ_BIT];
  // In a READ, index bit 6 selects the shadow set; in a write it marks the
  // commands, which are not fields.
  assign word_is_shadow = word_is_read && word_index[CFG_SHADOW_BIT];
  assign word_is_command = !word_is_read && word_index[CFG_SHADOW_BIT];
  assign word_field = word_index[FIELD_WIDTH-1:0];

  wire word_is_write = !word_is_read && !word_index[CFG_SHADOW_BIT];
  wire word_is_commit = (word_index == CFG_COMMIT);
  wire word_is_discard = (word_index == CFG_DISCARD);
  wire word_is_block_command = word_is_command && !word_is_commit && !word_is_discard;
  // The record tag: the field, with bit 6 set for a shadow READ or a command.
  wire [TAG_WIDTH-1:0] word_tag = word_index[TAG_WIDTH-1:0];

  // ------------------------------------------------------------ checks
  // Codes 1 to 3 reject the word itself and poison the shadow. COMMIT and
  // DISCARD are the front end's own: no field to name, value 0.
  wire own_command = word_is_commit || word_is_discard;
  wire value_is_zero = (word_value == 0);
  wire bad_index = !own_command && !field_ok;
  wire bad_value = (word_is_read || own_command) ? !value_is_zero : !value_ok;
  wire below_min = word_is_write && value_low;
  wire word_rejected = bad_index || bad_value || below_min;
  // Poison takes precedence over the block's refusal: a refused COMMIT
  // never leaves a partly rejected shadow waiting for a retry.
  wire commit_poisoned = !word_rejected && word_is_commit && poison_reg;
  wire word_refused = !word_rejected && !commit_poisoned &&
      (word_is_commit || word_is_block_command) && (refuse_code != 0);
  assign word_ok = !word_rejected && !commit_poisoned && !word_refused;

  // Accepted writes, DISCARD, block commands and (when the block acknowledges
  // them) COMMITs are the only words without a record when they apply.
  wire word_makes_record = !word_ok || word_is_read || (word_is_commit && !COMMIT_LATE);

  reg [RECORD_VALUE_WIDTH-1:0] error_code;

  always @* begin
    if (bad_index) begin
      error_code = CFG_ERR_BAD_INDEX;
    end else if (bad_value) begin
      error_code = CFG_ERR_BAD_VALUE;
    end else if (below_min) begin
      error_code = CFG_ERR_THRESHOLD_LOW;
    end else if (commit_poisoned) begin
      error_code = CFG_ERR_POISONED;
    end else begin
      error_code = refuse_code;
    end
  end

  // ------------------------------------------------------------ apply
  // An acknowledged COMMIT takes a free record register first; a word whose
  // record would need it that edge waits.
  wire ack_take = COMMIT_LATE && commit_ack_valid && !rec_valid_reg;
  wire word_apply = word_valid_reg && !word_hold &&
      !(word_makes_record && (rec_valid_reg || ack_take));

  assign write_en   = word_apply && word_ok && word_is_write;
  assign commit_en  = word_apply && word_ok && word_is_commit;
  assign command_en = word_apply && word_ok && word_is_block_command;
  assign reload_en  = word_apply && (commit_poisoned || (word_is_discard && !word_rejected));

  wire count_en = COMMIT_LATE ? ack_take : commit_en;
  wire [RECORD_VALUE_WIDTH-1:0] commit_count_next = commit_count_reg + COUNT_ONE;

  reg [31:0] record_next;

  always @* begin
    if (ack_take || (!COMMIT_LATE && word_ok && word_is_commit)) begin
      record_next = {EVT_COMMIT, 1'b0, COMMIT_TAG, commit_count_next};
    end else if (word_ok) begin
      // The only accepted word that makes a record here is a READ.
      record_next = {EVT_READBACK, 1'b0, word_tag, read_value};
    end else begin
      record_next = {EVT_CFG_ERROR, 1'b0, word_tag, error_code};
    end
  end

  // A word is taken only when its record, if it makes one, has a free record
  // register on the edge that applies it.
  assign s_cfg_ready = accept_en_reg && !rec_valid_reg &&
      !(word_valid_reg && (word_makes_record || word_hold));
  assign commit_ack_ready = COMMIT_LATE && !rec_valid_reg;

  wire cfg_handshake = s_cfg_valid && s_cfg_ready;

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      accept_en_reg    <= 1'b0;
      word_valid_reg   <= 1'b0;
      word_reg         <= 32'd0;
      poison_reg       <= 1'b0;
      commit_count_reg <= {RECORD_VALUE_WIDTH{1'b0}};
      rec_valid_reg    <= 1'b0;
      rec_data_reg     <= 32'd0;
    end else begin
      accept_en_reg <= 1'b1;
      if (cfg_handshake) begin
        word_valid_reg <= 1'b1;
        word_reg       <= s_cfg_data;
      end else if (word_apply) begin
        word_valid_reg <= 1'b0;
      end
      if (word_apply) begin
        if (word_rejected) begin
          poison_reg <= 1'b1;
        end else if (reload_en) begin
          poison_reg <= 1'b0;
        end
      end
      if (count_en) begin
        commit_count_reg <= commit_count_next;
      end
      if (ack_take || (word_apply && word_makes_record)) begin
        rec_valid_reg <= 1'b1;
        rec_data_reg  <= record_next;
      end else if (m_rec_ready) begin
        rec_valid_reg <= 1'b0;
      end
    end
  end

  assign word_valid   = word_valid_reg;
  assign poisoned     = poison_reg;
  assign commit_count = commit_count_reg;
  assign m_rec_valid  = rec_valid_reg;
  assign m_rec_data   = rec_data_reg;

endmodule
