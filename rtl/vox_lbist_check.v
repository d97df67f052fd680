// vox_lbist result checker: follows the TDO word stream of the program,
// checks Capture-IR, IDCODE and BYPASS, judges every driven pin in every
// pattern scan, keeps the per-pin flags and the first failing pattern, and
// latches the first cause of the run.

module vox_lbist_check #(
    parameter integer        N_BIDIR      = 16,
    parameter integer        N_IN         = 4,
    parameter integer        IR_LEN       = 5,
    parameter         [31:0] IDCODE       = 32'h1B5C_A0C3,
    parameter integer        IR_GUARD_BIT = 2
) (
    input  wire                 clk_sys,
    input  wire                 rst_sys,
    input  wire                 run_start,
    // TDO words from the engine (always taken)
    input  wire                 tdo_valid,
    input  wire [         31:0] tdo_data,
    // Active drive mask and the expected pattern of the scan being judged
    input  wire [  N_BIDIR-1:0] drive_mask,
    output wire [          9:0] judge_number,
    input  wire [  N_BIDIR-1:0] judge_pattern,
    // Guard level (synchronized) and ABORT
    input  wire                 guard_level,
    input  wire                 watch_guard,
    input  wire                 abort_hit,
    // To the sequencer
    output wire                 integrity_judged,
    output wire                 ext_ir_judged,
    output wire                 stop,
    output wire                 check_idle,
    // Results
    output wire [          3:0] cause,
    output wire [          9:0] first_fail,
    output wire [          8:0] fail_count,
    output wire [2*N_BIDIR-1:0] kinds,
    output wire [         31:0] idcode_seen,
    output wire [   IR_LEN-1:0] ir_seen
);

  `include "vox_jtag_master_defs.vh"
  `include "vox_lbist_defs.vh"

  localparam integer CELLS = 3 * N_BIDIR + N_IN;
  localparam integer SCAN_WORDS = (CELLS + 31) / 32;
  localparam integer WORD_SEL_WIDTH = 5;
  localparam integer LAST_WORD = SCAN_WORDS - 1;
  localparam [WORD_SEL_WIDTH-1:0] LAST_SCAN_WORD = LAST_WORD[WORD_SEL_WIDTH-1:0];
  localparam integer WORD_SUM_WIDTH = 4;

  // Position in the TDO stream: the six chain words, then pattern scans.
  localparam [2:0] POS_IR1 = 3'd0;
  localparam [2:0] POS_IDCODE = 3'd1;
  localparam [2:0] POS_IR2 = 3'd2;
  localparam [2:0] POS_BYPASS = 3'd3;
  localparam [2:0] POS_IR3 = 3'd4;
  localparam [2:0] POS_IR4 = 3'd5;
  localparam [2:0] POS_SCAN = 3'd6;

  // ------------------------------------------------------------ stage A: the word
  reg [31:0] word_reg;
  reg        word_pending_reg;

  always @(posedge clk_sys) begin
    if (rst_sys || run_start) begin
      word_reg         <= 32'h0;
      word_pending_reg <= 1'b0;
    end else begin
      word_pending_reg <= tdo_valid;
      if (tdo_valid) begin
        word_reg <= tdo_data;
      end
    end
  end

  // ------------------------------------------------------------ stage B: judge
  reg [2:0] pos_reg;
  reg [WORD_SEL_WIDTH-1:0] scan_word_reg;
  reg [LB_PAT_WIDTH-1:0] judge_number_reg;
  reg [3:0] cause_reg;
  reg [LB_PAT_WIDTH-1:0] first_fail_reg;
  reg [N_BIDIR-1:0] fail_reg;
  reg [N_BIDIR-1:0] read0_reg;
  reg [N_BIDIR-1:0] read1_reg;
  reg [31:0] idcode_seen_reg;
  reg [IR_LEN-1:0] ir_seen_reg;

  wire in_scan = (pos_reg == POS_SCAN);
  wire judge_scan_word = word_pending_reg && in_scan;
  wire judge_chain_word = word_pending_reg && !in_scan;
  wire                     pos_is_ir = (pos_reg == POS_IR1) || (pos_reg == POS_IR2) ||
      (pos_reg == POS_IR3) || (pos_reg == POS_IR4);
  wire [IR_LEN-1:0] ir_word = word_reg[IR_LEN-1:0];
  wire ir_guard_bit;

  generate
    if (IR_GUARD_BIT >= 0) begin : g_guard_bit
      assign ir_guard_bit = ir_word[IR_GUARD_BIT];
    end else begin : g_no_guard_bit
      assign ir_guard_bit = 1'b0;
    end
  endgenerate

  // The cause of a chain word, in the order the table lists them.
  reg [3:0] word_cause;

  always @* begin
    word_cause = LB_CAUSE_NONE;
    if (judge_chain_word) begin
      if (pos_is_ir) begin
        if (ir_word[1:0] != 2'b01) begin
          word_cause = LB_CAUSE_CAPTURE_IR;
        end else if (ir_guard_bit) begin
          word_cause = LB_CAUSE_GUARD;
        end
      end else if (pos_reg == POS_IDCODE) begin
        if (word_reg != IDCODE) begin
          word_cause = LB_CAUSE_IDCODE;
        end
      end else if (pos_reg == POS_BYPASS) begin
        if (word_reg[LB_BYPASS_BITS-1:0] != LB_BYPASS_TDO) begin
          word_cause = LB_CAUSE_BYPASS;
        end
      end
    end
  end

  // Per pin: the input cell 3p + 2 is a fixed bit of a fixed scan word.
  wire [N_BIDIR-1:0] mismatch;
  wire [N_BIDIR-1:0] judged_read0;
  wire [N_BIDIR-1:0] judged_read1;

  genvar pin;
  generate
    for (pin = 0; pin < N_BIDIR; pin = pin + 1) begin : g_pin
      localparam integer CELL = 3 * pin + 2;
      localparam integer PIN_WORD_INT = CELL / 32;
      localparam [WORD_SEL_WIDTH-1:0] PIN_WORD = PIN_WORD_INT[WORD_SEL_WIDTH-1:0];
      localparam integer PIN_BIT = CELL % 32;
      wire judged = judge_scan_word && (scan_word_reg == PIN_WORD) && drive_mask[pin];
      wire seen = word_reg[PIN_BIT];
      assign mismatch[pin]     = judged && (seen != judge_pattern[pin]);
      assign judged_read0[pin] = judged && !seen;
      assign judged_read1[pin] = judged && seen;
    end
  endgenerate

  wire [N_BIDIR-1:0] new_fail = mismatch & ~fail_reg;
  wire any_mismatch = |mismatch;
  wire last_scan_word = (scan_word_reg == LAST_SCAN_WORD);

  reg [3:0] cause_next;

  // First cause wins; at one edge a word's cause comes before the guard
  // level and ABORT.
  always @* begin
    cause_next = cause_reg;
    if (cause_reg == LB_CAUSE_NONE) begin
      if (word_cause != LB_CAUSE_NONE) begin
        cause_next = word_cause;
      end else if (watch_guard && guard_level) begin
        cause_next = LB_CAUSE_GUARD;
      end else if (abort_hit) begin
        cause_next = LB_CAUSE_ABORT;
      end
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys || run_start) begin
      pos_reg          <= POS_IR1;
      scan_word_reg    <= {WORD_SEL_WIDTH{1'b0}};
      judge_number_reg <= {LB_PAT_WIDTH{1'b0}};
      cause_reg        <= LB_CAUSE_NONE;
      first_fail_reg   <= LB_NO_FAIL_PAT;
      fail_reg         <= {N_BIDIR{1'b0}};
      read0_reg        <= {N_BIDIR{1'b0}};
      read1_reg        <= {N_BIDIR{1'b0}};
      idcode_seen_reg  <= 32'h0;
      ir_seen_reg      <= {IR_LEN{1'b0}};
    end else begin
      cause_reg <= cause_next;
      fail_reg  <= fail_reg | mismatch;
      read0_reg <= read0_reg | judged_read0;
      read1_reg <= read1_reg | judged_read1;
      if (any_mismatch && (first_fail_reg == LB_NO_FAIL_PAT)) begin
        first_fail_reg <= judge_number_reg;
      end
      if (judge_chain_word) begin
        pos_reg <= pos_reg + 3'd1;
        if (pos_reg == POS_IR1) begin
          ir_seen_reg <= ir_word;
        end
        if (pos_reg == POS_IDCODE) begin
          idcode_seen_reg <= word_reg;
        end
      end
      if (judge_scan_word) begin
        if (last_scan_word) begin
          scan_word_reg    <= {WORD_SEL_WIDTH{1'b0}};
          judge_number_reg <= judge_number_reg + 1'b1;
        end else begin
          scan_word_reg <= scan_word_reg + 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------ stage C: count
  // The pins that failed for the first time all sit in one scan word, so
  // the count adds a small per-word sum instead of a sum over every pin.
  reg     [       N_BIDIR-1:0] new_fail_reg;
  reg     [WORD_SEL_WIDTH-1:0] new_fail_word_reg;
  reg                          count_pending_reg;
  reg     [LB_COUNT_WIDTH-1:0] fail_count_reg;
  reg     [WORD_SUM_WIDTH-1:0] word_sum          [0:SCAN_WORDS-1];
  reg     [WORD_SUM_WIDTH-1:0] count_add;
  integer                      word_index;
  integer                      pin_index;

  always @* begin
    for (word_index = 0; word_index < SCAN_WORDS; word_index = word_index + 1) begin
      word_sum[word_index] = {WORD_SUM_WIDTH{1'b0}};
      for (pin_index = 0; pin_index < N_BIDIR; pin_index = pin_index + 1) begin
        if ((3 * pin_index + 2) / 32 == word_index) begin
          word_sum[word_index] = word_sum[word_index] +
              {{(WORD_SUM_WIDTH - 1) {1'b0}}, new_fail_reg[pin_index]};
        end
      end
    end
    count_add = {WORD_SUM_WIDTH{1'b0}};
    for (word_index = 0; word_index < SCAN_WORDS; word_index = word_index + 1) begin
      if ({27'h0, new_fail_word_reg} == word_index) begin
        count_add = word_sum[word_index];
      end
    end
  end

  always @(posedge clk_sys) begin
    if (rst_sys || run_start) begin
      new_fail_reg      <= {N_BIDIR{1'b0}};
      new_fail_word_reg <= {WORD_SEL_WIDTH{1'b0}};
      count_pending_reg <= 1'b0;
      fail_count_reg    <= {LB_COUNT_WIDTH{1'b0}};
    end else begin
      new_fail_reg      <= new_fail;
      new_fail_word_reg <= scan_word_reg;
      count_pending_reg <= judge_scan_word;
      if (count_pending_reg) begin
        fail_count_reg <= fail_count_reg + {{(LB_COUNT_WIDTH - WORD_SUM_WIDTH) {1'b0}}, count_add};
      end
    end
  end

  // ------------------------------------------------------------ outputs
  genvar kind_pin;
  generate
    for (kind_pin = 0; kind_pin < N_BIDIR; kind_pin = kind_pin + 1) begin : g_kind
      assign kinds[2*kind_pin+:2] = !fail_reg[kind_pin] ? LB_KIND_PASS :
          !read1_reg[kind_pin] ? LB_KIND_STUCK0 :
          !read0_reg[kind_pin] ? LB_KIND_STUCK1 : LB_KIND_DISAGREE;
    end
  endgenerate

  assign judge_number = judge_number_reg;
  assign integrity_judged = (pos_reg >= POS_IR3);
  assign ext_ir_judged = (pos_reg == POS_SCAN);
  assign stop = (cause_reg != LB_CAUSE_NONE);
  assign check_idle = !word_pending_reg && !count_pending_reg && !tdo_valid;
  assign cause            = (cause_reg != LB_CAUSE_NONE) ? cause_reg :
                            (|fail_reg) ? LB_CAUSE_PINS : LB_CAUSE_NONE;
  assign first_fail = first_fail_reg;
  assign fail_count = fail_count_reg;
  assign idcode_seen = idcode_seen_reg;
  assign ir_seen = ir_seen_reg;

endmodule
