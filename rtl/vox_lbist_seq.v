// vox_lbist sequencer: the test program in hardware. Issues the engine's
// command and data words phase by phase (reset, chain integrity, preload,
// EXTEST, one DR scan per pattern, back to Test-Logic-Reset; TRST first
// after a stop), waits for the checker at the two phase ends outside EXTEST,
// opens the guard watch and requests the TAP.

module vox_lbist_seq #(
    parameter integer               N_BIDIR    = 16,
    parameter integer               N_IN       = 4,
    parameter integer               IR_LEN     = 5,
    parameter         [ IR_LEN-1:0] IDCODE_OP  = {{(IR_LEN - 1) {1'b0}}, 1'b1},
    parameter         [ IR_LEN-1:0] SAMPLE_OP  = {{(IR_LEN - 2) {1'b0}}, 2'b10},
    parameter         [ IR_LEN-1:0] EXTEST_OP  = {{(IR_LEN - 3) {1'b0}}, 3'b110},
    parameter         [N_BIDIR-1:0] SAFE_O     = {N_BIDIR{1'b0}},
    parameter integer               AUTO_START = 0
) (
    input  wire               clk_sys,
    input  wire               rst_sys,
    // Start word, active settings
    input  wire               start_cmd,
    input  wire [        1:0] pattern_set,
    input  wire [N_BIDIR-1:0] drive_mask,
    // Pattern generator for the TDI data
    output wire [        9:0] tdi_number,
    input  wire [N_BIDIR-1:0] tdi_pattern,
    // Checker
    input  wire               stop,
    input  wire               integrity_judged,
    input  wire               ext_ir_judged,
    input  wire               check_idle,
    // TAP selector
    output wire               own_req,
    input  wire               granted,
    input  wire               released,
    // Engine
    output wire               s_cmd_valid,
    input  wire               s_cmd_ready,
    output wire [       31:0] s_cmd_data,
    input  wire               eng_idle,
    input  wire [        3:0] eng_tap_state,
    // Run state
    output wire               busy,
    output wire               done,
    output wire               run_start,
    output wire [        1:0] start_src,
    output wire               run_end,
    output wire               watch_guard,
    output wire               in_patterns,
    output wire [       19:0] run_cycles
);

  `include "vox_jtag_master_defs.vh"
  `include "vox_lbist_defs.vh"

  localparam integer CELLS = 3 * N_BIDIR + N_IN;
  localparam integer SCAN_WORDS = (CELLS + 31) / 32;
  localparam integer TDI_BITS = 32 * SCAN_WORDS;
  localparam integer WORD_SEL_WIDTH = 5;
  localparam integer CODE_BITS = $clog2(N_BIDIR + 2);
  localparam integer COUNT_SET = 2 * CODE_BITS;
  localparam integer WALK_SET = 2 * N_BIDIR;
  localparam integer LAST_WORD = SCAN_WORDS - 1;
  localparam [LB_PAT_WIDTH-1:0] COUNT_PATTERNS = COUNT_SET[LB_PAT_WIDTH-1:0];
  localparam [LB_PAT_WIDTH-1:0] WALK_PATTERNS = WALK_SET[LB_PAT_WIDTH-1:0];
  localparam [15:0] IR_BITS = IR_LEN[15:0];
  localparam [15:0] SCAN_BITS = CELLS[15:0];
  localparam [WORD_SEL_WIDTH-1:0] LAST_DATA_WORD = LAST_WORD[WORD_SEL_WIDTH-1:0];
  localparam [LB_RUN_CYCLES_WIDTH-1:0] RUN_CYCLES_MAX = {LB_RUN_CYCLES_WIDTH{1'b1}};

  // Program steps, in program order (the stop redirect and the guard watch
  // use the order).
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_TAKE = 5'd1;
  localparam [4:0] ST_TRST = 5'd2;
  localparam [4:0] ST_TLR = 5'd3;
  localparam [4:0] ST_I_IR1_MOVE = 5'd4;
  localparam [4:0] ST_I_IR1_SHIFT = 5'd5;
  localparam [4:0] ST_I_DR1_MOVE = 5'd6;
  localparam [4:0] ST_I_DR1_SHIFT = 5'd7;
  localparam [4:0] ST_I_IR2_MOVE = 5'd8;
  localparam [4:0] ST_I_IR2_SHIFT = 5'd9;
  localparam [4:0] ST_I_DR2_MOVE = 5'd10;
  localparam [4:0] ST_I_DR2_SHIFT = 5'd11;
  localparam [4:0] ST_I_WAIT = 5'd12;
  localparam [4:0] ST_P_IR_MOVE = 5'd13;
  localparam [4:0] ST_P_IR_SHIFT = 5'd14;
  localparam [4:0] ST_P_DR_MOVE = 5'd15;
  localparam [4:0] ST_P_DR_SHIFT = 5'd16;
  localparam [4:0] ST_E_IR_MOVE = 5'd17;
  localparam [4:0] ST_E_IR_SHIFT = 5'd18;
  localparam [4:0] ST_E_WAIT = 5'd19;
  localparam [4:0] ST_X_TMS = 5'd20;
  localparam [4:0] ST_X_SHIFT = 5'd21;
  localparam [4:0] ST_STOP_TRST = 5'd22;
  localparam [4:0] ST_END = 5'd23;
  localparam [4:0] ST_DRAIN = 5'd24;
  localparam [4:0] ST_GIVE = 5'd25;
  localparam [4:0] ST_FINISH = 5'd26;

  // Command words (doc/vox_jtag_master.rst). TDI idles at 1.
  localparam [31:0] CMD_TRST_1 = {JM_OP_TRST, 3'b000, 1'b1, 8'h00, 16'd1};
  localparam [31:0] CMD_MOVE_BASE = {JM_OP_MOVE, 3'b000, 1'b1, 24'h0};
  localparam [31:0] CMD_MOVE_TLR = CMD_MOVE_BASE | {28'h0, JM_TAP_RESET};
  localparam [31:0] CMD_MOVE_SHIFT_IR = CMD_MOVE_BASE | {28'h0, JM_TAP_SHIFT_IR};
  localparam [31:0] CMD_MOVE_SHIFT_DR = CMD_MOVE_BASE | {28'h0, JM_TAP_SHIFT_DR};
  // Update-xR, Select-DR, Capture-DR, Shift-DR: TMS 1, 1, 0, 0.
  localparam [4:0] SCAN_ENTRY_COUNT = 5'd4;
  localparam [15:0] SCAN_ENTRY_TMS = 16'h0003;
  localparam [31:0] CMD_SCAN_ENTRY = {
    JM_OP_TMS, 3'b000, 1'b1, 3'b000, SCAN_ENTRY_COUNT, SCAN_ENTRY_TMS
  };
  localparam [15:0] IDCODE_BITS = LB_IDCODE_BITS[15:0];
  localparam [15:0] BYPASS_BITS = LB_BYPASS_BITS[15:0];

  reg [4:0] state_reg;
  reg data_phase_reg;
  reg [WORD_SEL_WIDTH-1:0] data_left_reg;
  reg [TDI_BITS-1:0] tdi_reg;
  reg [LB_PAT_WIDTH-1:0] pat_number_reg;
  reg own_req_reg;
  reg busy_reg;
  reg done_reg;
  reg auto_pending_reg;
  reg guard_watch_reg;
  reg [LB_RUN_CYCLES_WIDTH-1:0] run_cycles_reg;

  wire [       LB_PAT_WIDTH-1:0] pattern_total =
      (pattern_set[LB_PATSET_COUNT_BIT] ? COUNT_PATTERNS : {LB_PAT_WIDTH{1'b0}}) +
      (pattern_set[LB_PATSET_WALK_BIT] ? WALK_PATTERNS : {LB_PAT_WIDTH{1'b0}});
  wire shift_safe = (pat_number_reg == pattern_total);

  // ------------------------------------------------------------ cell vectors
  wire [TDI_BITS-1:0] pattern_cells;
  wire [TDI_BITS-1:0] safe_cells;

  genvar cell_index;
  generate
    for (cell_index = 0; cell_index < TDI_BITS; cell_index = cell_index + 1) begin : g_cell
      if (cell_index < 3 * N_BIDIR && cell_index % 3 == 0) begin : g_output
        assign pattern_cells[cell_index] = drive_mask[cell_index/3] ? tdi_pattern[cell_index/3] : SAFE_O[cell_index/3];
        assign safe_cells[cell_index] = SAFE_O[cell_index/3];
      end else if (cell_index < 3 * N_BIDIR && cell_index % 3 == 1) begin : g_control
        assign pattern_cells[cell_index] = drive_mask[cell_index/3];
        assign safe_cells[cell_index]    = 1'b0;
      end else begin : g_input
        assign pattern_cells[cell_index] = 1'b0;
        assign safe_cells[cell_index]    = 1'b0;
      end
    end
  endgenerate

  // ------------------------------------------------------------ the step's word
  reg                      step_is_cmd;
  reg                      step_is_shift;
  reg [              31:0] step_cmd;
  reg [              15:0] shift_bits;
  reg                      shift_capture;
  reg [WORD_SEL_WIDTH-1:0] shift_last_word;
  reg [      TDI_BITS-1:0] shift_load;
  reg [               4:0] step_next;

  always @* begin
    step_is_cmd = 1'b1;
    step_is_shift = 1'b0;
    step_cmd = CMD_MOVE_TLR;
    shift_bits = IR_BITS;
    shift_capture = 1'b1;
    shift_last_word = {WORD_SEL_WIDTH{1'b0}};
    shift_load = {TDI_BITS{1'b0}};
    step_next = ST_END;
    case (state_reg)
      ST_TRST: begin
        step_cmd  = CMD_TRST_1;
        step_next = ST_TLR;
      end
      ST_TLR:  step_next = ST_I_IR1_MOVE;
      ST_I_IR1_MOVE: begin
        step_cmd  = CMD_MOVE_SHIFT_IR;
        step_next = ST_I_IR1_SHIFT;
      end
      ST_I_IR1_SHIFT: begin
        step_is_shift = 1'b1;
        shift_load[IR_LEN-1:0] = IDCODE_OP;
        step_next = ST_I_DR1_MOVE;
      end
      ST_I_DR1_MOVE: begin
        step_cmd  = CMD_MOVE_SHIFT_DR;
        step_next = ST_I_DR1_SHIFT;
      end
      ST_I_DR1_SHIFT: begin
        step_is_shift = 1'b1;
        shift_bits = IDCODE_BITS;
        shift_load[LB_IDCODE_BITS-1:0] = {LB_IDCODE_BITS{1'b1}};
        step_next = ST_I_IR2_MOVE;
      end
      ST_I_IR2_MOVE: begin
        step_cmd  = CMD_MOVE_SHIFT_IR;
        step_next = ST_I_IR2_SHIFT;
      end
      ST_I_IR2_SHIFT: begin
        step_is_shift = 1'b1;
        shift_load[IR_LEN-1:0] = {IR_LEN{1'b1}};
        step_next = ST_I_DR2_MOVE;
      end
      ST_I_DR2_MOVE: begin
        step_cmd  = CMD_MOVE_SHIFT_DR;
        step_next = ST_I_DR2_SHIFT;
      end
      ST_I_DR2_SHIFT: begin
        step_is_shift = 1'b1;
        shift_bits = BYPASS_BITS;
        shift_load[LB_BYPASS_BITS-1:0] = LB_BYPASS_TDI;
        step_next = ST_I_WAIT;
      end
      ST_P_IR_MOVE: begin
        step_cmd  = CMD_MOVE_SHIFT_IR;
        step_next = ST_P_IR_SHIFT;
      end
      ST_P_IR_SHIFT: begin
        step_is_shift = 1'b1;
        shift_load[IR_LEN-1:0] = SAMPLE_OP;
        step_next = ST_P_DR_MOVE;
      end
      ST_P_DR_MOVE: begin
        step_cmd  = CMD_MOVE_SHIFT_DR;
        step_next = ST_P_DR_SHIFT;
      end
      ST_P_DR_SHIFT: begin
        step_is_shift = 1'b1;
        shift_bits = SCAN_BITS;
        shift_capture = 1'b0;
        shift_last_word = LAST_DATA_WORD;
        shift_load = pattern_cells;
        step_next = ST_E_IR_MOVE;
      end
      ST_E_IR_MOVE: begin
        step_cmd  = CMD_MOVE_SHIFT_IR;
        step_next = ST_E_IR_SHIFT;
      end
      ST_E_IR_SHIFT: begin
        step_is_shift = 1'b1;
        shift_load[IR_LEN-1:0] = EXTEST_OP;
        step_next = ST_E_WAIT;
      end
      ST_X_TMS: begin
        step_cmd  = CMD_SCAN_ENTRY;
        step_next = ST_X_SHIFT;
      end
      ST_X_SHIFT: begin
        step_is_shift = 1'b1;
        shift_bits = SCAN_BITS;
        shift_last_word = LAST_DATA_WORD;
        shift_load = shift_safe ? safe_cells : pattern_cells;
        step_next = shift_safe ? ST_END : ST_X_TMS;
      end
      ST_STOP_TRST: begin
        step_cmd  = CMD_TRST_1;
        step_next = ST_END;
      end
      ST_END:  step_next = ST_DRAIN;
      default: step_is_cmd = 1'b0;
    endcase
    if (step_is_shift) begin
      step_cmd = {JM_OP_SHIFT, 10'h000, shift_capture, 1'b1, shift_bits};
    end
  end

  wire cmd_hs = step_is_cmd && s_cmd_ready;
  wire step_word_last = !step_is_shift || (data_phase_reg && data_left_reg == 0);
  // A stop (a fail, a guard trip, ABORT) sends END as the next step, TRST
  // first: trst_n takes the TAP to Test-Logic-Reset without passing
  // Update-xR, so a register left holding captured bits (Shift-xR after a
  // scan-entry TMS word or a MOVE) never updates, and EXTEST is never loaded
  // from Exit1-IR. RESET's own TRST stands for END's; after the final scan's
  // SHIFT the plain END applies the safe vector.
  wire stop_in_reset = (state_reg == ST_TRST) || (state_reg == ST_TLR);
  wire [4:0] stop_step = stop_in_reset ? ST_END : ST_STOP_TRST;
  wire [4:0] step_after = (stop && step_next < ST_STOP_TRST) ? stop_step : step_next;
  // An edge that samples rst_sys is no start edge: the run_start strobe
  // stays low through reset, though AUTO_START holds its request there.
  wire start_now = !rst_sys && (state_reg == ST_IDLE) && (start_cmd || auto_pending_reg);

  // Guard watch: the engine takes words ahead of their periods, so the step
  // is past RESET while its TRST and MOVE still run and a trip from before
  // the run is still being released. The watch opens at the edge after the
  // tracker first leaves Test-Logic-Reset (INTEGRITY's first rise), many
  // periods after the TRST, and lasts to the give request.
  wire watch_span = (state_reg >= ST_I_IR1_MOVE) && (state_reg <= ST_DRAIN);

  reg [4:0] state_next;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (start_now) state_next = ST_TAKE;
      ST_TAKE:   if (granted) state_next = stop ? ST_STOP_TRST : ST_TRST;
      ST_I_WAIT: if (integrity_judged) state_next = stop ? ST_STOP_TRST : ST_P_IR_MOVE;
      ST_E_WAIT: if (ext_ir_judged) state_next = stop ? ST_STOP_TRST : ST_X_TMS;
      ST_DRAIN:
      if (eng_idle && check_idle && eng_tap_state == JM_TAP_RESET) begin
        state_next = ST_GIVE;
      end
      ST_GIVE:   if (released) state_next = ST_FINISH;
      ST_FINISH: state_next = ST_IDLE;
      default:   if (cmd_hs && step_word_last) state_next = step_after;
    endcase
  end

  always @(posedge clk_sys) begin
    if (rst_sys) begin
      state_reg        <= ST_IDLE;
      data_phase_reg   <= 1'b0;
      data_left_reg    <= {WORD_SEL_WIDTH{1'b0}};
      tdi_reg          <= {TDI_BITS{1'b0}};
      pat_number_reg   <= {LB_PAT_WIDTH{1'b0}};
      own_req_reg      <= 1'b0;
      busy_reg         <= 1'b0;
      done_reg         <= 1'b0;
      auto_pending_reg <= (AUTO_START != 0);
      guard_watch_reg  <= 1'b0;
      run_cycles_reg   <= {LB_RUN_CYCLES_WIDTH{1'b0}};
    end else begin
      guard_watch_reg <= watch_span && (guard_watch_reg || eng_tap_state != JM_TAP_RESET);
      state_reg <= state_next;
      if (start_now) begin
        own_req_reg      <= 1'b1;
        busy_reg         <= 1'b1;
        done_reg         <= 1'b0;
        auto_pending_reg <= 1'b0;
        pat_number_reg   <= {LB_PAT_WIDTH{1'b0}};
        run_cycles_reg   <= {LB_RUN_CYCLES_WIDTH{1'b0}};
      end else if (busy_reg && run_cycles_reg != RUN_CYCLES_MAX) begin
        run_cycles_reg <= run_cycles_reg + 1'b1;
      end
      if (state_reg == ST_DRAIN && state_next == ST_GIVE) begin
        own_req_reg <= 1'b0;
      end
      if (state_reg == ST_FINISH) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
      end
      if (cmd_hs && step_is_shift) begin
        if (!data_phase_reg) begin
          data_phase_reg <= 1'b1;
          data_left_reg  <= shift_last_word;
          tdi_reg        <= shift_load;
        end else begin
          tdi_reg <= tdi_reg >> 32;
          if (data_left_reg == 0) begin
            data_phase_reg <= 1'b0;
            if (state_reg == ST_P_DR_SHIFT || state_reg == ST_X_SHIFT) begin
              pat_number_reg <= pat_number_reg + 1'b1;
            end
          end else begin
            data_left_reg <= data_left_reg - 1'b1;
          end
        end
      end
    end
  end

  assign s_cmd_valid = step_is_cmd;
  assign s_cmd_data  = (step_is_shift && data_phase_reg) ? tdi_reg[31:0] : step_cmd;
  assign tdi_number  = pat_number_reg;
  assign own_req     = own_req_reg;
  assign busy        = busy_reg;
  assign done        = done_reg;
  assign run_start   = start_now;
  assign start_src   = start_cmd ? LB_SRC_WORD : LB_SRC_AUTO;
  assign run_end     = (state_reg == ST_FINISH);
  assign watch_guard = guard_watch_reg && watch_span;
  assign in_patterns = (state_reg == ST_X_TMS) || (state_reg == ST_X_SHIFT);
  assign run_cycles  = run_cycles_reg;

endmodule
