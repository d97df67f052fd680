// Unit test of vox_scan_evt_src against a reference written from the
// specification's Events section and Resets table: a TAP model drives
// tap_state, tap_tlr, tap_tlr_next and ir_value, and every tck rising edge is
// checked for the expected FIFO write (strobe and the 22-bit word: kind, lost,
// value). Three instances (IR_LEN 3, 5 and 20) share the stimulus.

// Random delays are computed at run time and are never zero.
/* verilator lint_off ZERODLY */
module tb_evt_src;

  `include "vox_scan_defs.vh"

  localparam int TCK_HALF = 5000;  // time units between tck edges
  localparam int NUM_DUTS = 3;
  localparam int IR_LEN_SHORT = 3;
  localparam int IR_LEN_DEFAULT = 5;
  localparam int IR_LEN_LONG = 20;
  localparam int RANDOM_CYCLES = 40000;
  localparam int WATCHDOG_EDGES = 120000;
  // Simulation-time bound: every tck cycle, with its longest trst_n and
  // stopped-TCK pauses, stays far below this.
  localparam longint WATCHDOG_TIME = 64'd4_000_000_000;
  localparam int MAX_FAIL_LINES = 40;
  localparam int MAX_HELD_EDGES = 4;
  // IR latch contents after trst_n or Test-Logic-Reset: the default IDCODE_OP.
  localparam logic [19:0] IR_RESET_VALUE = 20'h00001;
  // Event FIFO word, typed from the specification's Event FIFO section:
  // [21] kind (0 UPDATE_IR, 1 TAP_RESET), [20] lost, [19:0] value.
  localparam int WORD_WIDTH = 22;
  localparam logic KIND_UPDATE_IR = 1'b0;
  localparam logic KIND_TAP_RESET = 1'b1;

  // ------------------------------------------------------------------ DUTs
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic wr_rst = 1'b0;
  // wr_full: the planned full level, registered on tck as the FIFO's
  // pointer compare is, and 1 while the write side is in reset when
  // full_in_reset is set, as the common FIFO reads; with it clear the write
  // side's reset alone must refuse the word.
  logic wr_full_q = 1'b0;
  logic full_in_reset = 1'b1;
  wire wr_full = wr_full_q | (wr_rst & full_in_reset);
  logic [3:0] tap_state = TAP_RESET;
  logic tap_tlr = 1'b1;
  // tap_ctrl's next-state decode: Test-Logic-Reset after this rising edge.
  wire tap_tlr_next;
  logic [19:0] ir_latch = IR_RESET_VALUE;
  logic [19:0] ir_shift_value = 20'h0;

  wire m_wr_valid_short;
  wire [WORD_WIDTH-1:0] m_wr_data_short;
  wire m_wr_valid_default;
  wire [WORD_WIDTH-1:0] m_wr_data_default;
  wire m_wr_valid_long;
  wire [WORD_WIDTH-1:0] m_wr_data_long;

  vox_scan_evt_src #(
      .IR_LEN(IR_LEN_SHORT)
  ) u_dut_short (
      .tck         (tck),
      .trst_n      (trst_n),
      .wr_rst      (wr_rst),
      .tap_state   (tap_state),
      .tap_tlr     (tap_tlr),
      .tap_tlr_next(tap_tlr_next),
      .ir_value    (ir_latch[IR_LEN_SHORT-1:0]),
      .m_wr_valid  (m_wr_valid_short),
      .m_wr_data   (m_wr_data_short),
      .wr_full     (wr_full)
  );

  vox_scan_evt_src #(
      .IR_LEN(IR_LEN_DEFAULT)
  ) u_dut_default (
      .tck         (tck),
      .trst_n      (trst_n),
      .wr_rst      (wr_rst),
      .tap_state   (tap_state),
      .tap_tlr     (tap_tlr),
      .tap_tlr_next(tap_tlr_next),
      .ir_value    (ir_latch[IR_LEN_DEFAULT-1:0]),
      .m_wr_valid  (m_wr_valid_default),
      .m_wr_data   (m_wr_data_default),
      .wr_full     (wr_full)
  );

  vox_scan_evt_src #(
      .IR_LEN(IR_LEN_LONG)
  ) u_dut_long (
      .tck         (tck),
      .trst_n      (trst_n),
      .wr_rst      (wr_rst),
      .tap_state   (tap_state),
      .tap_tlr     (tap_tlr),
      .tap_tlr_next(tap_tlr_next),
      .ir_value    (ir_latch[IR_LEN_LONG-1:0]),
      .m_wr_valid  (m_wr_valid_long),
      .m_wr_data   (m_wr_data_long),
      .wr_full     (wr_full)
  );

  int errors = 0;
  int seed = 0;
  int edges = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL t=%0t edge=%0d %s", $time, edges, msg);
  endtask

  initial begin
    #(WATCHDOG_TIME);
    $fatal(1, "FAIL watchdog: simulation time limit reached at edge %0d", edges);
  end

  // ------------------------------------------------- TAP model (spec table)
  // State flop and tap_tlr flop ("next state is Test-Logic-Reset"), both
  // forced asynchronously by trst_n, as the specification defines them.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state <= TAP_RESET;
      tap_tlr   <= 1'b1;
    end else begin
      tap_state <= tck_tb_pkg::tap_next(tap_state, tms);
      tap_tlr   <= (tck_tb_pkg::tap_next(tap_state, tms) == TAP_RESET);
    end
  end

  // As tap_ctrl decodes it: from the state flop and tms only, so under
  // trst_n (state Test-Logic-Reset) it follows tms.
  assign tap_tlr_next = (tck_tb_pkg::tap_next(tap_state, tms) == TAP_RESET);

  // The IR shift stage holds random data; the latch loads it on the falling
  // edge in Update-IR and loads IDCODE in Test-Logic-Reset and on trst_n.
  always @(posedge tck) begin
    ir_shift_value <= 20'($urandom);
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_latch <= IR_RESET_VALUE;
    end else if (tap_state == TAP_UPDATE_IR) begin
      ir_latch <= ir_shift_value;
    end else if (tap_state == TAP_RESET) begin
      ir_latch <= IR_RESET_VALUE;
    end
  end

  // ------------------------------------------------------------- reference
  // Reference state for the Events section's TAP_RESET rule:
  // - trst flag: set when trst_n falls, cleared by each rising edge while
  //   trst_n is high; its value at an edge names the cause.
  // - two views of the previous rising edge, kept through trst_n and wr_rst
  //   and undefined until the first edge: tap_tlr as that edge sampled it,
  //   and the state it left the TAP in as the rule reads it (tap_tlr_next
  //   there, or Test-Logic-Reset if trst_n was low at that edge; the trst
  //   flag cannot stand in for that level, as it also holds a trst_n
  //   released before the edge).
  // - lost flags, each cleared by a written record:
  //   ref_lost: records a full FIFO refused; wr_rst clears it.
  //   ref_rst_lost: records refused while the write side is in reset, in
  //   the current (or last) write-side reset; a tck edge that sees the trst
  //   flag while the write side is still in that reset clears it, which also
  //   gives it its first value at power-up (ref_rst_lost_known).
  //   ref_old_rst_lost: the same, from an earlier write-side reset that no
  //   record has reported yet; a written record clears it, and so does a
  //   tck edge that sees the trst flag in a later write-side reset.
  logic ref_trst_flag = 1'b0;
  logic ref_prev_tlr = 1'b0;
  logic ref_prev_after = 1'b0;
  logic ref_prev_tlr_next = 1'b0;
  bit ref_prev_known = 0;
  logic ref_prev_wr_rst = 1'b0;
  logic ref_lost = 1'b0;
  logic ref_rst_lost = 1'b0;
  logic ref_old_rst_lost = 1'b0;
  bit ref_rst_lost_known = 0;

  // Writes seen on each DUT's strobe, counted apart from the reference.
  int dut_writes[NUM_DUTS];
  int writes_mark[NUM_DUTS];
  // Written words with the lost bit set, per DUT, for the directed cases.
  int dut_lost_writes[NUM_DUTS];
  int lost_writes_mark[NUM_DUTS];

  // Coverage of the situations the reference saw.
  int n_update_ir_written = 0;
  int n_tms_reset_written = 0;
  int n_trst_written = 0;
  int n_dropped_full = 0;
  int n_lost_written = 0;
  int n_refused_reset = 0;
  // Written records whose lost bit reports a refusal in the write-side
  // reset, and those that report one from an earlier reset.
  int n_lost_rst_written = 0;
  int n_lost_old_rst_written = 0;
  // Edges that see the trst flag in the write-side reset and so clear a
  // pending report of refusals in it (or the refusal at that edge).
  int n_rst_report_cleared = 0;
  // Edges that see the trst flag in a write-side reset while refusals of an
  // earlier reset are still unreported: that report is cleared too.
  int n_old_report_kept = 0;
  int n_long_ir_values = 0;
  int n_trst_no_entry = 0;
  // trst_n entries in the cycle right after the edge that left TLR, with
  // trst_n high since the edge before it: recorded.
  int n_trst_after_tlr_exit = 0;
  int n_trst_held_written = 0;
  int n_entry_after_wr_rst = 0;
  // trst_n entries in the cycle right after the first edge at which trst_n
  // is high again, where the trst flag is still set: recorded like any
  // other. The earlier assertion a pulse between two edges, or trst_n held
  // low across edges and released.
  int n_reentry_after_pulse = 0;
  int n_reentry_after_held = 0;

  // Entry model, from what the Events section calls an entry: the TAP
  // reaching Test-Logic-Reset from another state, by a rising edge (TMS) or
  // by trst_n asserted outside it. Each entry owes one record at the next
  // rising edge. The rule above is checked against this model at every edge.
  // An entry since the previous edge, or made by it through TMS.
  bit ent_pending = 0;
  // That entry is a trst_n assertion.
  bit ent_by_trst = 0;
  // trst_n fell since the previous edge.
  bit trst_fell_in_cycle = 0;
  // As seen at the previous edge: trst_n fell in the cycle before it, the
  // trst flag, and whether it took the TAP out of Test-Logic-Reset.
  bit prev_trst_fell = 0;
  bit prev_flag = 0;
  bit prev_left_tlr = 0;

  initial begin
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      dut_writes[dut] = 0;
      writes_mark[dut] = 0;
      dut_lost_writes[dut] = 0;
      lost_writes_mark[dut] = 0;
    end
  end

  // tap_state still holds the state before the reset here: the TAP model
  // forces it with a nonblocking assignment.
  always @(negedge trst_n) begin
    ref_trst_flag = 1'b1;
    trst_fell_in_cycle = 1;
    if (tap_state != TAP_RESET) begin
      if (ent_pending) $fatal(1, "FAIL testbench: two TLR entries between two edges");
      ent_pending = 1;
      ent_by_trst = 1;
    end
  end

  // A new write-side reset: the refusals of the previous one, not yet
  // reported, are no longer in "the same" reset. Before the first clear
  // the flag holds the design's random initial value, which the power-up
  // reset (both resets together) defines.
  always @(posedge wr_rst) begin
    ref_lost = 1'b0;
    if (ref_rst_lost_known) begin
      ref_old_rst_lost = ref_old_rst_lost | ref_rst_lost;
      ref_rst_lost = 1'b0;
    end
  end

  function automatic logic [19:0] ir_mask(input int dut);
    case (dut)
      0: return 20'((1 << IR_LEN_SHORT) - 1);
      1: return 20'((1 << IR_LEN_DEFAULT) - 1);
      default: return 20'hFFFFF;
    endcase
  endfunction

  function automatic logic [WORD_WIDTH-1:0] make_word(input logic kind, input logic lost,
                                                      input logic [19:0] value);
    return {kind, lost, value};
  endfunction

  function automatic string dut_name(input int dut);
    case (dut)
      0: return "IR_LEN=3";
      1: return "IR_LEN=5";
      default: return "IR_LEN=20";
    endcase
  endfunction

  always @(posedge tck) begin : reference_check
    logic act_valid[NUM_DUTS];
    logic [WORD_WIDTH-1:0] act_data[NUM_DUTS];
    logic tlr_entry;
    logic tms_entry_now;
    logic after_release;
    logic owed_record;
    logic update_ir_exit;
    logic event_now;
    logic exp_kind;
    logic [19:0] exp_value;
    logic exp_write;
    logic exp_lost;
    logic lost_next;
    logic rst_lost_next;
    logic old_rst_lost_next;
    logic [WORD_WIDTH-1:0] exp_data;

    act_valid[0] = m_wr_valid_short;
    act_valid[1] = m_wr_valid_default;
    act_valid[2] = m_wr_valid_long;
    act_data[0]  = m_wr_data_short;
    act_data[1]  = m_wr_data_default;
    act_data[2]  = m_wr_data_long;

    edges++;
    if (edges > WATCHDOG_EDGES) $fatal(1, "FAIL watchdog: %0d tck edges without finishing", edges);

    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (act_valid[dut] === 1'b1) begin
        dut_writes[dut]++;
        if (act_data[dut][WORD_WIDTH-2] === 1'b1) dut_lost_writes[dut]++;
      end
    end

    tlr_entry = ref_prev_known && tap_tlr && !(ref_prev_tlr && ref_prev_after);
    update_ir_exit = (tap_state == TAP_UPDATE_IR);

    // The entry model's view of this edge. A trst_n entry comes right after
    // a release when the trst flag was set at the previous edge: the TAP
    // left Test-Logic-Reset at that edge, just after trst_n released. It is
    // owed a record like any other.
    tms_entry_now = trst_n && (tap_state != TAP_RESET) &&
        (tck_tb_pkg::tap_next(tap_state, tms) == TAP_RESET);
    after_release = ent_pending && ent_by_trst && prev_flag;
    owed_record = ent_pending;
    if (ent_pending && !tap_tlr) $fatal(1, "FAIL testbench: TLR entry pending outside TLR");
    if (after_release && !prev_left_tlr)
      $fatal(1, "FAIL testbench: entry after a release without an edge that left TLR");
    if (ref_prev_known && owed_record != tlr_entry)
      fail($sformatf(
           "reference: the TAP_RESET rule gives %b, the entry model %b (pending=%b by_trst=%b)",
           tlr_entry,
           owed_record,
           ent_pending,
           ent_by_trst
           ));
    // The stimulus is tap_ctrl's: without trst_n since the previous edge,
    // that edge's tap_tlr_next is the tap_tlr it left.
    if (ref_prev_known && !ref_trst_flag && tap_tlr !== ref_prev_tlr_next)
      $fatal(1, "FAIL testbench: tap_tlr=%b after tap_tlr_next=%b", tap_tlr, ref_prev_tlr_next);
    if (ref_prev_known && after_release) begin
      if (prev_trst_fell) n_reentry_after_pulse++;
      else n_reentry_after_held++;
    end
    if (ref_prev_known && owed_record && ent_by_trst && prev_left_tlr && !after_release)
      n_trst_after_tlr_exit++;
    if (ref_prev_known && ref_trst_flag && !ent_pending) n_trst_no_entry++;
    if (tlr_entry && update_ir_exit) $fatal(1, "FAIL testbench: TLR entry seen in Update-IR");
    // The TLR history is undefined before the first edge; the write side
    // is in reset at that edge (the FIFO releases it only on tck), so
    // nothing may be written whatever the history holds.
    if (!ref_prev_known && !wr_rst) $fatal(1, "FAIL testbench: first tck edge needs wr_rst = 1");

    event_now = 1'b0;
    exp_kind  = KIND_UPDATE_IR;
    exp_value = 20'h0;
    if (tlr_entry) begin
      event_now = 1'b1;
      exp_kind  = KIND_TAP_RESET;
      exp_value = ref_trst_flag ? RESET_CAUSE_TRST : RESET_CAUSE_TMS;
    end else if (update_ir_exit) begin
      event_now = 1'b1;
      exp_kind  = KIND_UPDATE_IR;
      exp_value = ir_latch;
    end

    // Lost rule: a full FIFO or the write side in reset refuses the
    // record and the next written record carries lost; the one report
    // cleared unwritten is that of refusals in a write-side reset, this one
    // or an earlier one not yet reported, that an edge of a write-side reset
    // sees trst_n at (this edge's refusal included).
    exp_write = 1'b0;
    exp_lost = ref_lost || ref_rst_lost || ref_old_rst_lost;
    lost_next = ref_lost;
    rst_lost_next = ref_rst_lost;
    old_rst_lost_next = ref_old_rst_lost;
    if (wr_rst && ref_trst_flag) begin
      if (ref_rst_lost_known && (ref_rst_lost || event_now)) n_rst_report_cleared++;
      if (ref_old_rst_lost) n_old_report_kept++;
      rst_lost_next = 1'b0;
      old_rst_lost_next = 1'b0;
      ref_rst_lost_known = 1;
    end
    if (event_now) begin
      if (wr_rst) begin
        n_refused_reset++;
        if (!ref_trst_flag) rst_lost_next = 1'b1;
      end else if (wr_full) begin
        n_dropped_full++;
        lost_next = 1'b1;
      end else begin
        if (!ref_rst_lost_known)
          $fatal(1, "FAIL testbench: a record written before both resets defined the lost flag");
        exp_write = 1'b1;
        lost_next = 1'b0;
        rst_lost_next = 1'b0;
        old_rst_lost_next = 1'b0;
        if (exp_lost) n_lost_written++;
        if (ref_rst_lost) n_lost_rst_written++;
        if (ref_old_rst_lost) n_lost_old_rst_written++;
        if (exp_kind == KIND_UPDATE_IR) begin
          n_update_ir_written++;
          if (exp_value[19:IR_LEN_DEFAULT] != 0) n_long_ir_values++;
        end else begin
          if (exp_value == RESET_CAUSE_TMS) n_tms_reset_written++;
          else n_trst_written++;
          if (!trst_n) n_trst_held_written++;
          if (ref_prev_wr_rst) n_entry_after_wr_rst++;
        end
      end
    end

    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      exp_data = make_word(exp_kind, exp_lost, exp_value & ir_mask(dut));
      if (act_valid[dut] !== exp_write) begin
        fail($sformatf(
             "%s m_wr_valid=%b exp %b (state=%h tlr=%b prev=%b after=%b flag=%b trst_n=%b full=%b rst=%b)",
             dut_name(
                 dut
             ),
             act_valid[dut],
             exp_write,
             tap_state,
             tap_tlr,
             ref_prev_tlr,
             ref_prev_after,
             ref_trst_flag,
             trst_n,
             wr_full,
             wr_rst
             ));
      end else if (exp_write && act_data[dut] !== exp_data) begin
        fail($sformatf(
             "%s m_wr_data: expected %06h got %06h (state=%h trst_flag=%b)",
             dut_name(
                 dut
             ),
             exp_data,
             act_data[dut],
             tap_state,
             ref_trst_flag
             ));
      end
    end

    prev_left_tlr      = tap_tlr && trst_n && (tck_tb_pkg::tap_next(tap_state, tms) != TAP_RESET);
    prev_flag          = ref_trst_flag;
    prev_trst_fell     = trst_fell_in_cycle;
    trst_fell_in_cycle = 0;
    ent_pending        = tms_entry_now;
    ent_by_trst        = 0;
    ref_prev_tlr       = tap_tlr;
    ref_prev_after     = tap_tlr_next || !trst_n;
    ref_prev_tlr_next  = tap_tlr_next;
    ref_prev_known     = 1;
    ref_prev_wr_rst    = wr_rst;
    ref_trst_flag      = !trst_n;
    ref_lost           = wr_rst ? 1'b0 : lost_next;
    ref_rst_lost       = rst_lost_next;
    ref_old_rst_lost   = old_rst_lost_next;
  end

  // ------------------------------------------------------------- stimulus
  // Synchronous TB drivers (wr_full and the wr_rst release) change just
  // after the rising edge, as the FIFO's TCK-domain flops do.
  logic full_plan = 1'b0;
  bit   wr_rst_release = 0;

  task automatic tck_cycle(input logic tms_value);
    tms = tms_value;
    #(TCK_HALF);
    tck = 1'b1;
    wr_full_q <= full_plan;
    if (wr_rst_release) begin
      wr_rst <= 1'b0;
      wr_rst_release = 0;
    end
    #(TCK_HALF);
    tck = 1'b0;
  endtask

  task automatic tms_bits(input int count, input logic tms_value);
    for (int cycle = 0; cycle < count; cycle++) tck_cycle(tms_value);
  endtask

  task automatic goto_run_idle();
    if (tap_state != TAP_RUN_IDLE) begin
      tms_bits(5, 1'b1);
      tck_cycle(1'b0);
    end
  endtask

  // From Run-Test/Idle to any state along the shortest TMS path.
  task automatic goto_state(input logic [3:0] target);
    logic [31:0] path;
    int path_len;
    goto_run_idle();
    path_len = tck_tb_pkg::tap_path(TAP_RUN_IDLE, target, path);
    for (int step = 0; step < path_len; step++) tck_cycle(path[step]);
    if (tap_state != target) $fatal(1, "FAIL testbench: reached %h, not %h", tap_state, target);
  endtask

  // From Run-Test/Idle: an IR scan of shift_count bits, optionally through
  // Pause-IR and Exit2-IR, leaving Update-IR with leave_tms.
  task automatic ir_scan(input int shift_count, input bit via_pause, input logic leave_tms);
    tck_cycle(1'b1);  // Select-DR
    tck_cycle(1'b1);  // Select-IR
    tck_cycle(1'b0);  // Capture-IR
    tck_cycle(1'b0);  // Shift-IR
    tms_bits(shift_count, 1'b0);
    tck_cycle(1'b1);  // Exit1-IR
    if (via_pause) begin
      tms_bits(1 + $urandom_range(3), 1'b0);  // Pause-IR
      tck_cycle(1'b1);  // Exit2-IR
    end
    tck_cycle(1'b1);  // Update-IR
    tck_cycle(leave_tms);  // leaves Update-IR: the record's edge
  endtask

  // trst_n low and high again between two rising edges (tck is low).
  task automatic trst_pulse();
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
  endtask

  // trst_n held low across held_edges rising edges with random TMS.
  task automatic trst_held(input int held_edges);
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    for (int cycle = 0; cycle < held_edges; cycle++) tck_cycle(1'($urandom_range(1)));
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
  endtask

  // The write side's reset, asserted between edges; wr_full reads 1 in it
  // as the FIFO gives, or (bad input) follows the plan, at random.
  task automatic assert_wr_rst();
    #(1 + $urandom_range(TCK_HALF / 2));
    full_in_reset = 1'($urandom_range(1));
    wr_rst = 1'b1;
  endtask

  task automatic expect_count(input string what, input int got, input int want);
    if (got != want) fail($sformatf("%s: reference saw %0d, intended %0d", what, got, want));
  endtask

  task automatic mark_writes();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      writes_mark[dut] = dut_writes[dut];
      lost_writes_mark[dut] = dut_lost_writes[dut];
    end
  endtask

  // Words with lost = 1 each DUT wrote since mark_writes.
  task automatic expect_lost_writes(input string what, input int want);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (dut_lost_writes[dut] - lost_writes_mark[dut] != want)
        fail($sformatf(
             "%s: %s wrote %0d records with lost = 1, expected %0d",
             what,
             dut_name(
                 dut
             ),
             dut_lost_writes[dut] - lost_writes_mark[dut],
             want
             ));
    end
  endtask

  // Records each DUT wrote since mark_writes, against the intended count.
  task automatic expect_writes(input string what, input int want);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (dut_writes[dut] - writes_mark[dut] != want)
        fail($sformatf(
             "%s: %s wrote %0d records, expected %0d",
             what,
             dut_name(
                 dut
             ),
             dut_writes[dut] - writes_mark[dut],
             want
             ));
    end
  endtask

  task automatic spec_constants_check();
    // Codes typed from the specification's tables, against the shared file.
    if (TAP_RESET != 4'hF || TAP_RUN_IDLE != 4'hC || TAP_UPDATE_IR != 4'hD ||
        TAP_SELECT_IR != 4'h4 || TAP_SHIFT_IR != 4'hA || TAP_EXIT1_IR != 4'h9)
      fail("TAP state codes in vox_scan_defs.vh differ from the specification");
    if (RESET_CAUSE_TMS != 20'd1 || RESET_CAUSE_TRST != 20'd2)
      fail("TAP_RESET cause codes in vox_scan_defs.vh differ from the specification");
    if (EVT_TCK_WORD_WIDTH != WORD_WIDTH || EVT_TCK_KIND_BIT != 21 || EVT_TCK_LOST_BIT != 20 ||
        EVT_VALUE_MSB != 19 || EVT_VALUE_LSB != 0 || EVT_TCK_KIND_UPDATE_IR != KIND_UPDATE_IR ||
        EVT_TCK_KIND_TAP_RESET != KIND_TAP_RESET)
      fail("event FIFO word layout in vox_scan_defs.vh differs from the specification");
  endtask

  // trst_n while TCK stands still, low or high after a rising edge: no tck
  // rising edge, so nothing can be written however long TCK stays stopped;
  // the first rising edge afterwards writes TAP_RESET with cause trst_n (the
  // per-edge reference checks that edge), and later edges in
  // Test-Logic-Reset write nothing more.
  task automatic trst_tck_stopped(input logic stop_high, input logic [3:0] from_state);
    int before_trst;
    int before_tms;
    goto_run_idle();
    if (from_state == TAP_SHIFT_DR) begin
      tck_cycle(1'b1);  // Select-DR
      tck_cycle(1'b0);  // Capture-DR
      tck_cycle(1'b0);  // Shift-DR
    end
    before_trst = n_trst_written;
    before_tms  = n_tms_reset_written;
    if (stop_high) begin
      tms = 1'b0;
      #(TCK_HALF);
      tck = 1'b1;
      wr_full_q <= full_plan;
    end
    #(TCK_HALF * (10 + $urandom_range(40)));
    trst_n = 1'b0;
    #(TCK_HALF * (1 + $urandom_range(20)));
    trst_n = 1'b1;
    #(TCK_HALF * (10 + $urandom_range(40)));
    if (stop_high) begin
      tck = 1'b0;
      #(TCK_HALF);
    end
    expect_count(
        $sformatf(
        "trst_n with tck stopped %s: records before tck resumes", stop_high ? "high" : "low"),
        n_trst_written, before_trst);
    tck_cycle(1'b1);
    expect_count(
        $sformatf(
        "trst_n with tck stopped %s: record at the first rising edge", stop_high ? "high" : "low"),
        n_trst_written, before_trst + 1);
    tms_bits(4, 1'b1);
    expect_count($sformatf("trst_n with tck stopped %s: trst records", stop_high ? "high" : "low"),
                 n_trst_written, before_trst + 1);
    expect_count($sformatf("trst_n with tck stopped %s: TMS records", stop_high ? "high" : "low"),
                 n_tms_reset_written, before_tms);
  endtask

  // A trst_n pulse between two edges from each state other than
  // Test-Logic-Reset: exactly one record, TAP_RESET with cause trst_n, on
  // the first rising edge after it, and nothing on the edges after that.
  // Run-Test/Idle is reached by the edge that leaves TLR; every other state
  // has been seen by an edge before the pulse.
  task automatic trst_from_every_state();
    int before_trst;
    int before_tms;
    logic [3:0] from_state;
    for (int code = 0; code < 16; code++) begin
      from_state = 4'(code);
      if (from_state != TAP_RESET) begin
        goto_state(from_state);
        before_trst = n_trst_written;
        before_tms  = n_tms_reset_written;
        mark_writes();
        trst_pulse();
        tck_cycle(1'($urandom_range(1)));
        expect_writes(
            $sformatf(
            "trst_n pulse in %s: records at the first edge", tck_tb_pkg::tap_name(from_state)), 1);
        expect_count(
            $sformatf(
            "trst_n pulse in %s: trst record at the first edge", tck_tb_pkg::tap_name(from_state)),
            n_trst_written, before_trst + 1);
        tms_bits(2, 1'b1);
        expect_writes($sformatf("trst_n pulse in %s: records", tck_tb_pkg::tap_name(from_state)),
                      1);
        expect_count($sformatf("trst_n pulse in %s: TMS records", tck_tb_pkg::tap_name(from_state)),
                     n_tms_reset_written, before_tms);
      end
    end
  endtask

  // The lost rule for records refused while the FIFO's write side is in
  // reset. Each case counts the words each DUT writes and those with lost
  // set, as the specification gives them; the per-edge reference checks
  // every word as well.
  task automatic lost_in_reset_cases();
    int before_refused;
    int before_drop;
    int before_rst_lost;
    int before_old_rst_lost;
    int before_cleared;
    int before_kept;

    // One record refused in the write-side reset: the next written record
    // carries lost = 1, the one after it lost = 0.
    before_refused  = n_refused_reset;
    before_rst_lost = n_lost_rst_written;
    goto_run_idle();
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    ir_scan(2, 0, 1'b0);  // refused
    wr_rst_release = 1;
    tck_cycle(1'b0);  // last edge in the reset
    expect_writes("one record refused in wr_rst: records in the reset", 0);
    ir_scan(2, 0, 1'b0);
    expect_writes("one record refused in wr_rst: records after it", 1);
    expect_lost_writes("one record refused in wr_rst: first record after it has lost", 1);
    ir_scan(3, 1, 1'b0);
    expect_writes("one record refused in wr_rst: records after it", 2);
    expect_lost_writes("one record refused in wr_rst: records with lost", 1);
    expect_count("one record refused in wr_rst: refused", n_refused_reset, before_refused + 1);
    expect_count("one record refused in wr_rst: reported", n_lost_rst_written, before_rst_lost + 1);

    // Several records refused in one reset (UPDATE_IR to Select-DR, a TMS
    // entry, UPDATE_IR again): one record with lost = 1 reports them all.
    before_refused  = n_refused_reset;
    before_rst_lost = n_lost_rst_written;
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    ir_scan(4, 1, 1'b1);  // refused; to Select-DR
    tck_cycle(1'b1);  // Select-IR
    tck_cycle(1'b1);  // enters TLR
    tck_cycle(1'b1);  // TMS entry refused
    tck_cycle(1'b0);  // Run-Test/Idle
    ir_scan(1, 0, 1'b0);  // refused
    wr_rst_release = 1;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("several records refused in wr_rst: records after them", 2);
    expect_lost_writes("several records refused in wr_rst: records with lost", 1);
    expect_count("several records refused in wr_rst: refused", n_refused_reset, before_refused + 3);
    expect_count("several records refused in wr_rst: reported", n_lost_rst_written,
                 before_rst_lost + 1);

    // A refusal, then a trst_n entry seen in the same reset: both resets
    // together, the report is cleared; the next record has lost = 0.
    before_refused = n_refused_reset;
    before_cleared = n_rst_report_cleared;
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    ir_scan(2, 0, 1'b0);  // refused
    trst_pulse();
    tck_cycle(1'b1);  // trst_n entry in the reset: refused, report cleared
    wr_rst_release = 1;
    tck_cycle(1'b1);
    tck_cycle(1'b0);  // leaves TLR
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("refusal then trst_n in wr_rst: records", 2);
    expect_lost_writes("refusal then trst_n in wr_rst: records with lost", 0);
    expect_count("refusal then trst_n in wr_rst: refused", n_refused_reset, before_refused + 2);
    expect_count("refusal then trst_n in wr_rst: reports cleared", n_rst_report_cleared,
                 before_cleared + 1);

    // The same with trst_n pulsed while the TAP is already in TLR (no entry,
    // no event at that edge) and then held low across two edges: an edge
    // that sees trst_n asserted since the previous one clears the report.
    before_refused = n_refused_reset;
    before_cleared = n_rst_report_cleared;
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    ir_scan(3, 0, 1'b1);  // refused; to Select-DR
    tck_cycle(1'b1);  // Select-IR
    tck_cycle(1'b1);  // enters TLR
    tck_cycle(1'b1);  // TMS entry refused
    trst_pulse();
    tck_cycle(1'b1);  // trst_n in TLR: report cleared
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    tms_bits(2, 1'b1);
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
    wr_rst_release = 1;
    tck_cycle(1'b1);
    tck_cycle(1'b0);  // leaves TLR
    ir_scan(2, 0, 1'b0);
    expect_writes("refusals then trst_n in TLR in wr_rst: records", 1);
    expect_lost_writes("refusals then trst_n in TLR in wr_rst: records with lost", 0);
    expect_count("refusals then trst_n in TLR in wr_rst: refused", n_refused_reset,
                 before_refused + 2);
    expect_count("refusals then trst_n in TLR in wr_rst: reports cleared", n_rst_report_cleared,
                 before_cleared + 1);

    // trst_n seen first, then a refusal in the same reset: that refusal is
    // after the clear, so it is reported.
    before_refused  = n_refused_reset;
    before_rst_lost = n_lost_rst_written;
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    trst_pulse();
    tck_cycle(1'b0);  // trst_n entry refused, report cleared; leaves TLR
    ir_scan(2, 0, 1'b0);  // refused
    wr_rst_release = 1;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("trst_n then a refusal in wr_rst: records", 2);
    expect_lost_writes("trst_n then a refusal in wr_rst: records with lost", 1);
    expect_count("trst_n then a refusal in wr_rst: refused", n_refused_reset, before_refused + 2);
    expect_count("trst_n then a refusal in wr_rst: reported", n_lost_rst_written,
                 before_rst_lost + 1);

    // A refusal, the reset ends, a full FIFO drops a record, then a record
    // is written: lost = 1 once.
    before_refused = n_refused_reset;
    before_drop = n_dropped_full;
    before_rst_lost = n_lost_rst_written;
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    ir_scan(2, 0, 1'b0);  // refused
    wr_rst_release = 1;
    full_plan = 1'b1;
    tck_cycle(1'b0);  // last edge in the reset; wr_full rises after it
    ir_scan(3, 0, 1'b0);  // dropped by the full FIFO
    full_plan = 1'b0;
    tck_cycle(1'b0);  // wr_full falls after this edge
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("refusal in wr_rst, then a full drop: records", 2);
    expect_lost_writes("refusal in wr_rst, then a full drop: records with lost", 1);
    expect_count("refusal in wr_rst, then a full drop: refused", n_refused_reset,
                 before_refused + 1);
    expect_count("refusal in wr_rst, then a full drop: dropped", n_dropped_full, before_drop + 1);
    expect_count("refusal in wr_rst, then a full drop: reported", n_lost_rst_written,
                 before_rst_lost + 1);

    // A full drop, then a refusal in the reset: rst_sys clears the first
    // report, the refusal sets the other; one record with lost = 1.
    before_drop = n_dropped_full;
    before_rst_lost = n_lost_rst_written;
    full_plan = 1'b1;
    tck_cycle(1'b0);
    mark_writes();
    ir_scan(2, 0, 1'b0);  // dropped
    full_plan = 1'b0;
    assert_wr_rst();
    ir_scan(2, 0, 1'b0);  // refused
    wr_rst_release = 1;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("full drop, then a refusal in wr_rst: records", 2);
    expect_lost_writes("full drop, then a refusal in wr_rst: records with lost", 1);
    expect_count("full drop, then a refusal in wr_rst: dropped", n_dropped_full, before_drop + 1);
    expect_count("full drop, then a refusal in wr_rst: reported", n_lost_rst_written,
                 before_rst_lost + 1);

    // A full drop, a refusal in the reset and trst_n seen in it: both
    // reports cleared, the next record has lost = 0.
    before_cleared = n_rst_report_cleared;
    full_plan = 1'b1;
    tck_cycle(1'b0);
    mark_writes();
    ir_scan(2, 0, 1'b0);  // dropped
    full_plan = 1'b0;
    assert_wr_rst();
    ir_scan(2, 0, 1'b0);  // refused
    trst_pulse();
    wr_rst_release = 1;
    tck_cycle(1'b1);  // trst_n entry in the reset: refused, report cleared
    tck_cycle(1'b0);  // leaves TLR
    ir_scan(2, 0, 1'b0);
    expect_writes("full drop, refusal and trst_n in wr_rst: records", 1);
    expect_lost_writes("full drop, refusal and trst_n in wr_rst: records with lost", 0);
    expect_count("full drop, refusal and trst_n in wr_rst: reports cleared", n_rst_report_cleared,
                 before_cleared + 1);

    // A refusal in one reset, then a second reset without trst_n and no
    // event between them: the report carries through the second reset.
    before_old_rst_lost = n_lost_old_rst_written;
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    ir_scan(2, 0, 1'b0);  // refused
    wr_rst_release = 1;
    tck_cycle(1'b0);
    tms_bits(2, 1'b0);  // Run-Test/Idle, no event
    assert_wr_rst();
    tms_bits(2, 1'b0);
    wr_rst_release = 1;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("refusal, then a second wr_rst: records", 2);
    expect_lost_writes("refusal, then a second wr_rst: records with lost", 1);
    expect_count("refusal, then a second wr_rst: reported from the earlier reset",
                 n_lost_old_rst_written, before_old_rst_lost + 1);

    // A refusal in one reset, then a second reset in which an edge sees
    // trst_n, no record between them: the trst_n edge clears the report of
    // the earlier refusal too (a power-up trst_n cannot be told from it).
    before_old_rst_lost = n_lost_old_rst_written;
    before_kept = n_old_report_kept;
    tck_cycle(1'b0);
    mark_writes();
    assert_wr_rst();
    ir_scan(2, 0, 1'b0);  // refused
    wr_rst_release = 1;
    tck_cycle(1'b0);
    tms_bits(2, 1'b0);  // Run-Test/Idle, no event
    assert_wr_rst();
    trst_pulse();
    tck_cycle(1'b0);  // trst_n entry in the second reset: refused, not reported
    wr_rst_release = 1;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("refusal, then a second wr_rst with trst_n: records", 2);
    expect_lost_writes("refusal, then a second wr_rst with trst_n: records with lost", 0);
    expect_count("refusal, then a second wr_rst with trst_n: cleared at the trst_n edge",
                 n_old_report_kept, before_kept + 1);
    expect_count("refusal, then a second wr_rst with trst_n: none reported from the earlier reset",
                 n_lost_old_rst_written, before_old_rst_lost);
  endtask

  task automatic directed_cases();
    int before_ir;
    int before_tms;
    int before_trst;
    int before_drop;
    int before_lost;
    int before_refused;
    int before_cleared;
    int before_no_entry;
    int before_after_rst;
    int before_reentry_pulse;
    int before_reentry_held;

    // Power-up: trst_n and wr_rst together, tck stopped. The first edge
    // defines the TLR history under the write-side reset; nothing is
    // written before or after the release, as the TAP stays in
    // Test-Logic-Reset throughout.
    mark_writes();
    tms_bits(3, 1'b1);
    wr_rst_release = 1;
    tms_bits(6, 1'b1);
    expect_writes("power-up in Test-Logic-Reset", 0);

    // trst_n pulse while already in Test-Logic-Reset, write side running:
    // no entry, no record.
    before_trst = n_trst_written;
    before_no_entry = n_trst_no_entry;
    mark_writes();
    trst_pulse();
    tms_bits(4, 1'b1);
    expect_writes("trst_n pulse in Test-Logic-Reset", 0);
    expect_count("trst_n pulse in Test-Logic-Reset: trst records", n_trst_written, before_trst);
    expect_count("trst_n pulse in Test-Logic-Reset: edges without entry", n_trst_no_entry,
                 before_no_entry + 1);

    // trst_n held low across 4 edges while already in Test-Logic-Reset.
    mark_writes();
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    tms_bits(4, 1'b1);
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
    tms_bits(3, 1'b1);
    expect_writes("trst_n held across 4 edges in Test-Logic-Reset", 0);

    // IR scans: leave Update-IR to Run-Test/Idle and to Select-DR, with and
    // without Pause-IR.
    before_ir = n_update_ir_written;
    tck_cycle(1'b0);
    ir_scan(IR_LEN_LONG - 1, 0, 1'b0);
    ir_scan(4, 1, 1'b0);
    ir_scan(1, 0, 1'b1);  // Update-IR -> Select-DR
    tck_cycle(1'b0);  // Capture-DR
    tck_cycle(1'b1);  // Exit1-DR
    tck_cycle(1'b1);  // Update-DR
    tck_cycle(1'b0);  // Run-Test/Idle
    expect_count("UPDATE_IR records from IR scans", n_update_ir_written, before_ir + 3);

    // Five TMS ones from Shift-DR: one TMS record, none while TLR holds.
    before_tms = n_tms_reset_written;
    tck_cycle(1'b1);
    tck_cycle(1'b0);
    tck_cycle(1'b0);  // Shift-DR
    tms_bits(15, 1'b1);
    expect_count("TMS reset record from Shift-DR", n_tms_reset_written, before_tms + 1);

    // Select-IR -> Test-Logic-Reset in one edge.
    before_tms = n_tms_reset_written;
    tck_cycle(1'b0);
    tck_cycle(1'b1);
    tck_cycle(1'b1);  // Select-IR
    tms_bits(4, 1'b1);
    expect_count("TMS reset record from Select-IR", n_tms_reset_written, before_tms + 1);

    // trst_n between the edge entering TLR by TMS and the first edge that
    // sees it: that edge is the entry's one record, and trst_n has been low
    // since the previous edge, so its cause is trst_n.
    before_tms  = n_tms_reset_written;
    before_trst = n_trst_written;
    goto_run_idle();
    tck_cycle(1'b1);
    tck_cycle(1'b1);
    tck_cycle(1'b1);  // enters TLR
    trst_pulse();
    tms_bits(4, 1'b1);
    expect_count("trst_n at TLR entry: TMS records", n_tms_reset_written, before_tms);
    expect_count("trst_n at TLR entry: trst records", n_trst_written, before_trst + 1);

    // trst_n in Update-IR after the IR latch loaded: the TAP leaves
    // Update-IR through the reset, so the edge writes the trst record only.
    before_ir   = n_update_ir_written;
    before_trst = n_trst_written;
    goto_run_idle();
    tck_cycle(1'b1);
    tck_cycle(1'b1);
    tck_cycle(1'b0);
    tck_cycle(1'b0);
    tck_cycle(1'b1);  // Exit1-IR
    tck_cycle(1'b1);  // Update-IR; the falling edge loads the latch
    trst_pulse();
    tms_bits(3, 1'b1);
    expect_count("trst_n in Update-IR: UPDATE_IR records", n_update_ir_written, before_ir);
    expect_count("trst_n in Update-IR: trst records", n_trst_written, before_trst + 1);

    // trst_n in Test-Logic-Reset, then tms = 0 on the first edge: no
    // entry, no record; re-entering TLR by TMS gives a TMS record.
    before_tms  = n_tms_reset_written;
    before_trst = n_trst_written;
    trst_pulse();
    tck_cycle(1'b0);
    tms_bits(6, 1'b1);
    expect_count("trst_n in TLR then leave: trst records", n_trst_written, before_trst);
    expect_count("trst_n in TLR then leave: TMS records", n_tms_reset_written, before_tms + 1);

    // trst_n pulse between edges from Run-Test/Idle: one record, cause
    // trst_n, on the next edge.
    before_tms  = n_tms_reset_written;
    before_trst = n_trst_written;
    goto_run_idle();
    tck_cycle(1'b0);
    mark_writes();
    trst_pulse();
    tck_cycle(1'b1);
    expect_writes("trst_n pulse from Run-Test/Idle: records at the next edge", 1);
    expect_count("trst_n pulse from Run-Test/Idle: trst records at the next edge", n_trst_written,
                 before_trst + 1);
    tms_bits(4, 1'b1);
    expect_writes("trst_n pulse from Run-Test/Idle: records", 1);
    expect_count("trst_n pulse from Run-Test/Idle: TMS records", n_tms_reset_written, before_tms);

    // trst_n pulse from Run-Test/Idle in the cycle after the edge that left
    // TLR: the TAP is not in TLR when trst_n asserts, so this is an entry,
    // and one entry gives one record, cause trst_n.
    before_tms  = n_tms_reset_written;
    before_trst = n_trst_written;
    tms_bits(2, 1'b1);  // in TLR, seen by an edge
    tck_cycle(1'b0);  // leaves TLR
    mark_writes();
    trst_pulse();
    tck_cycle(1'b1);
    expect_writes("trst_n pulse in Run-Test/Idle just entered from TLR: records at the next edge",
                  1);
    expect_count("trst_n pulse in Run-Test/Idle just entered from TLR: trst records",
                 n_trst_written, before_trst + 1);
    tms_bits(4, 1'b1);
    expect_writes("trst_n pulse in Run-Test/Idle just entered from TLR: records", 1);
    expect_count("trst_n pulse in Run-Test/Idle just entered from TLR: TMS records",
                 n_tms_reset_written, before_tms);

    // trst_n asserted again in the cycle right after the first edge that
    // follows an earlier assertion. The earlier pulse, from Run-Test/Idle,
    // is an entry recorded at that edge, which samples trst_n high and
    // leaves TLR on tms = 0; the second pulse re-enters TLR, a second entry
    // and a second record.
    before_tms = n_tms_reset_written;
    before_trst = n_trst_written;
    before_reentry_pulse = n_reentry_after_pulse;
    goto_run_idle();
    tck_cycle(1'b0);  // an edge sees Run-Test/Idle
    mark_writes();
    trst_pulse();
    tck_cycle(1'b0);  // the trst record; leaves TLR
    expect_writes("trst_n again right after a pulse: records at the first edge after it", 1);
    trst_pulse();  // re-enters TLR in the cycle right after that edge
    tck_cycle(1'b1);
    expect_writes("trst_n again right after a pulse: records at the edge after the second", 2);
    tms_bits(4, 1'b1);
    expect_writes("trst_n again right after a pulse: records", 2);
    expect_count("trst_n again right after a pulse: trst records", n_trst_written, before_trst + 2);
    expect_count("trst_n again right after a pulse: TMS records", n_tms_reset_written, before_tms);
    expect_count("trst_n again right after a pulse: entries right after a release",
                 n_reentry_after_pulse, before_reentry_pulse + 1);

    // The same when the earlier assertion found the TAP in TLR and made no
    // record: the entry by the second pulse makes one.
    before_trst = n_trst_written;
    before_reentry_pulse = n_reentry_after_pulse;
    mark_writes();
    trst_pulse();  // in TLR, seen by the edges above: no entry
    tck_cycle(1'b0);  // leaves TLR
    trst_pulse();
    tck_cycle(1'b1);
    tms_bits(3, 1'b1);
    expect_writes("trst_n again right after a pulse in TLR: records", 1);
    expect_count("trst_n again right after a pulse in TLR: trst records", n_trst_written,
                 before_trst + 1);
    expect_count("trst_n again right after a pulse in TLR: entries right after a release",
                 n_reentry_after_pulse, before_reentry_pulse + 1);

    // trst_n held low across 2 edges from Run-Test/Idle and released, then
    // an edge leaves TLR and trst_n asserts again in the next cycle: the
    // trst flag was still set at that edge, but trst_n was high there, so
    // the second entry makes a second record.
    before_trst = n_trst_written;
    before_reentry_held = n_reentry_after_held;
    goto_run_idle();
    tck_cycle(1'b0);  // an edge sees Run-Test/Idle
    mark_writes();
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    tms_bits(2, 1'b0);  // the first writes the trst record
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
    tck_cycle(1'b0);  // leaves TLR with the trst flag still set
    trst_pulse();
    tck_cycle(1'b1);
    tms_bits(3, 1'b1);
    expect_writes("second entry right after trst_n held and released: records", 2);
    expect_count("second entry right after trst_n held and released: trst records", n_trst_written,
                 before_trst + 2);
    expect_count("second entry right after trst_n held and released: entries", n_reentry_after_held,
                 before_reentry_held + 1);

    // With one edge between the edge that left TLR and the second pulse,
    // the second entry is recorded too.
    before_trst = n_trst_written;
    before_reentry_pulse = n_reentry_after_pulse;
    goto_run_idle();
    tck_cycle(1'b0);  // an edge sees Run-Test/Idle
    mark_writes();
    trst_pulse();
    tck_cycle(1'b0);  // the trst record; leaves TLR
    tck_cycle(1'b0);  // an edge without trst_n sees Run-Test/Idle
    trst_pulse();
    tck_cycle(1'b1);
    expect_writes("second trst_n pulse two edges after the first: records at its edge", 2);
    tms_bits(3, 1'b1);
    expect_writes("second trst_n pulse two edges after the first: records", 2);
    expect_count("second trst_n pulse two edges after the first: trst records", n_trst_written,
                 before_trst + 2);
    expect_count("second trst_n pulse two edges after the first: entries right after a release",
                 n_reentry_after_pulse, before_reentry_pulse);

    // TMS entry right after a trst_n pulse: the trst record's edge leaves
    // TLR, three TMS ones re-enter it, and the edge that sees it writes
    // cause TMS (the trst flag was cleared by the edges in between).
    before_tms  = n_tms_reset_written;
    before_trst = n_trst_written;
    goto_run_idle();
    tck_cycle(1'b0);  // an edge sees Run-Test/Idle
    mark_writes();
    trst_pulse();
    tck_cycle(1'b0);  // trst record; to Run-Test/Idle
    tck_cycle(1'b1);  // Select-DR
    tck_cycle(1'b1);  // Select-IR
    tck_cycle(1'b1);  // enters TLR
    tck_cycle(1'b1);  // TMS record
    expect_writes("TMS entry after a trst_n pulse: records", 2);
    expect_count("TMS entry after a trst_n pulse: trst records", n_trst_written, before_trst + 1);
    expect_count("TMS entry after a trst_n pulse: TMS records", n_tms_reset_written,
                 before_tms + 1);

    // The same after trst_n held low across 2 edges.
    before_tms  = n_tms_reset_written;
    before_trst = n_trst_written;
    goto_run_idle();
    tck_cycle(1'b0);  // an edge sees Run-Test/Idle
    mark_writes();
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    tms_bits(2, 1'b0);
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
    tck_cycle(1'b0);  // to Run-Test/Idle
    tms_bits(4, 1'b1);
    expect_writes("TMS entry after trst_n held: records", 2);
    expect_count("TMS entry after trst_n held: trst records", n_trst_written, before_trst + 1);
    expect_count("TMS entry after trst_n held: TMS records", n_tms_reset_written, before_tms + 1);

    // Full FIFO: three records dropped, the next written carries lost, the
    // one after does not.
    before_drop = n_dropped_full;
    before_lost = n_lost_written;
    goto_run_idle();
    full_plan = 1'b1;
    tck_cycle(1'b0);  // wr_full rises after this edge
    ir_scan(2, 0, 1'b0);
    ir_scan(3, 1, 1'b0);
    tms_bits(5, 1'b1);  // TLR entry while full
    tck_cycle(1'b0);
    full_plan = 1'b0;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    ir_scan(2, 0, 1'b0);
    expect_count("records dropped while full", n_dropped_full, before_drop + 3);
    expect_count("records written with lost", n_lost_written, before_lost + 1);

    // A drop by a full FIFO, then wr_rst with no event in it: rst_sys clears
    // the full-FIFO lost flag, the next record has lost = 0.
    before_drop = n_dropped_full;
    before_lost = n_lost_written;
    full_plan   = 1'b1;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    full_plan = 1'b0;
    assert_wr_rst();
    tck_cycle(1'b0);
    wr_rst_release = 1;
    tms_bits(2, 1'b0);
    mark_writes();
    ir_scan(2, 0, 1'b0);
    expect_count("drop before wr_rst", n_dropped_full, before_drop + 1);
    expect_count("lost after wr_rst", n_lost_written, before_lost);
    expect_writes("drop before wr_rst: records after it", 1);
    expect_lost_writes("drop before wr_rst: records with lost after it", 0);

    // Records whose edge falls in wr_rst are refused, the last of them a
    // trst_n entry: that edge sees trst_n in the same write-side reset and
    // clears the report, so the record after the release has lost = 0; the
    // TAP still in TLR after the release writes nothing.
    before_refused = n_refused_reset;
    before_lost = n_lost_written;
    before_trst = n_trst_written;
    before_tms = n_tms_reset_written;
    before_cleared = n_rst_report_cleared;
    mark_writes();
    assert_wr_rst();
    ir_scan(3, 0, 1'b0);
    tms_bits(5, 1'b1);
    tck_cycle(1'b0);
    tck_cycle(1'b0);  // an edge sees Run-Test/Idle
    trst_pulse();
    tck_cycle(1'b1);
    wr_rst_release = 1;
    tms_bits(2, 1'b1);
    expect_writes("TLR seen under wr_rst: records after the release", 0);
    tck_cycle(1'b0);
    ir_scan(3, 0, 1'b0);
    expect_writes("records refused under wr_rst, then trst_n: records", 1);
    expect_lost_writes("records refused under wr_rst, then trst_n: records with lost", 0);
    expect_count("records refused under wr_rst", n_refused_reset, before_refused + 3);
    expect_count("lost after records refused under wr_rst, then trst_n", n_lost_written,
                 before_lost);
    expect_count("records refused under wr_rst, then trst_n: reports cleared", n_rst_report_cleared,
                 before_cleared + 1);
    expect_count("records discarded under wr_rst: trst records", n_trst_written, before_trst);
    expect_count("records discarded under wr_rst: TMS records", n_tms_reset_written, before_tms);

    // TMS entry just after the write-side reset releases: the edge under
    // wr_rst enters TLR, the first edge after the release sees it and
    // writes cause TMS with lost = 0 although a record was dropped before
    // the reset.
    before_tms = n_tms_reset_written;
    before_drop = n_dropped_full;
    before_lost = n_lost_written;
    before_after_rst = n_entry_after_wr_rst;
    goto_run_idle();
    full_plan = 1'b1;
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);  // dropped
    full_plan = 1'b0;
    tck_cycle(1'b0);  // wr_full falls after this edge
    tck_cycle(1'b1);  // Select-DR
    tck_cycle(1'b1);  // Select-IR
    assert_wr_rst();
    wr_rst_release = 1;
    tck_cycle(1'b1);  // enters TLR under wr_rst; wr_rst releases after it
    mark_writes();
    tck_cycle(1'b1);
    expect_writes("TMS entry just after wr_rst release: records at the first edge", 1);
    tms_bits(3, 1'b1);
    expect_writes("TMS entry just after wr_rst release: records", 1);
    expect_count("TMS entry just after wr_rst release: TMS records", n_tms_reset_written,
                 before_tms + 1);
    expect_count("TMS entry just after wr_rst release: drops", n_dropped_full, before_drop + 1);
    expect_count("TMS entry just after wr_rst release: lost records", n_lost_written, before_lost);
    expect_count("TMS entry just after wr_rst release: entries after release", n_entry_after_wr_rst,
                 before_after_rst + 1);

    // trst_n entry just after the write-side reset releases.
    before_trst = n_trst_written;
    before_after_rst = n_entry_after_wr_rst;
    goto_run_idle();
    assert_wr_rst();
    wr_rst_release = 1;
    tck_cycle(1'b0);  // last edge under wr_rst
    trst_pulse();
    mark_writes();
    tck_cycle(1'b1);
    expect_writes("trst_n entry just after wr_rst release: records at the first edge", 1);
    tms_bits(3, 1'b1);
    expect_writes("trst_n entry just after wr_rst release: records", 1);
    expect_count("trst_n entry just after wr_rst release: trst records", n_trst_written,
                 before_trst + 1);
    expect_count("trst_n entry just after wr_rst release: entries after release",
                 n_entry_after_wr_rst, before_after_rst + 1);

    // trst_n entry seen on the last edge under wr_rst: refused, not written
    // again after the release, and not reported (trst_n seen in that reset).
    before_trst = n_trst_written;
    before_refused = n_refused_reset;
    goto_run_idle();
    tck_cycle(1'b0);  // an edge sees Run-Test/Idle
    assert_wr_rst();
    trst_pulse();
    wr_rst_release = 1;
    mark_writes();
    tck_cycle(1'b1);  // sees the entry under wr_rst
    tms_bits(4, 1'b1);
    expect_writes("trst_n entry on the last wr_rst edge: records", 0);
    expect_count("trst_n entry on the last wr_rst edge: refused", n_refused_reset,
                 before_refused + 1);
    expect_count("trst_n entry on the last wr_rst edge: trst records", n_trst_written, before_trst);
    mark_writes();
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    expect_writes("trst_n entry on the last wr_rst edge: records after it", 1);
    expect_lost_writes("trst_n entry on the last wr_rst edge: records with lost after it", 0);

    lost_in_reset_cases();

    // trst record dropped by a full FIFO marks the next record lost.
    before_drop = n_dropped_full;
    before_lost = n_lost_written;
    goto_run_idle();
    full_plan = 1'b1;
    tck_cycle(1'b0);
    trst_pulse();
    tck_cycle(1'b1);
    full_plan = 1'b0;
    tck_cycle(1'b0);
    tck_cycle(1'b0);
    ir_scan(2, 0, 1'b0);
    expect_count("trst record dropped while full", n_dropped_full, before_drop + 1);
    expect_count("lost after dropped trst record", n_lost_written, before_lost + 1);

    trst_tck_stopped(1'b0, TAP_RUN_IDLE);
    trst_tck_stopped(1'b1, TAP_SHIFT_DR);
    trst_tck_stopped(1'b0, TAP_SHIFT_DR);
    trst_tck_stopped(1'b1, TAP_RUN_IDLE);

    trst_from_every_state();

    // TCK running while trst_n is held low across 4 rising edges: exactly 1
    // record, TAP_RESET with cause trst_n, on the first of them. trst_n
    // asserts in Run-Test/Idle, entered by the previous edge from TLR.
    goto_run_idle();
    before_trst = n_trst_written;
    before_tms  = n_tms_reset_written;
    mark_writes();
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    tck_cycle(1'b0);
    expect_writes("trst_n held low: records at the first edge", 1);
    tms_bits(3, 1'b0);
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
    tms_bits(3, 1'b1);
    expect_writes("trst_n held low across 4 tck rising edges", 1);
    expect_count("trst_n held low across 4 tck rising edges: trst records", n_trst_written,
                 before_trst + 1);
    expect_count("trst_n held low across 4 tck rising edges: TMS records", n_tms_reset_written,
                 before_tms);

    // The same from Run-Test/Idle after an edge has seen it.
    before_trst = n_trst_written;
    goto_run_idle();
    tck_cycle(1'b0);
    mark_writes();
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b0;
    tms_bits(4, 1'b0);
    #(1 + $urandom_range(TCK_HALF / 2));
    trst_n = 1'b1;
    tms_bits(3, 1'b1);
    expect_writes("trst_n held low across 4 edges after Run-Test/Idle was seen", 1);
    expect_count("trst_n held low across 4 edges after Run-Test/Idle was seen: trst records",
                 n_trst_written, before_trst + 1);
  endtask

  task automatic random_cases();
    int tms_one_pct;
    int full_pct;
    int wr_rst_edges;
    int pick;

    tms_one_pct  = 50;
    full_pct     = 20;
    wr_rst_edges = 0;
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if (cycle % 500 == 0) begin
        tms_one_pct = 20 + $urandom_range(60);
        full_pct = ($urandom_range(3) == 0) ? 0 : $urandom_range(70);
      end
      // wr_full in bursts: the plan changes only now and then.
      if ($urandom_range(7) == 0) full_plan = ($urandom_range(99) < full_pct);
      if (wr_rst_edges > 0) begin
        wr_rst_edges--;
        if (wr_rst_edges == 0) wr_rst_release = 1;
      end
      pick = $urandom_range(999);
      if (pick < 3) begin
        trst_pulse();
      end else if (pick < 5 && !wr_rst && !wr_rst_release) begin
        assert_wr_rst();
        wr_rst_edges = 1 + $urandom_range(5);
      end else if (pick < 12 && wr_rst_edges == 0 && !wr_rst) begin
        goto_run_idle();
        ir_scan($urandom_range(IR_LEN_LONG + 2), $urandom_range(1), 1'($urandom_range(1)));
      end else if (pick < 14) begin
        trst_held(1 + $urandom_range(MAX_HELD_EDGES - 1));
      end else if (pick < 17) begin
        // A second assertion in the cycle after the next edge: an entry
        // right after a release when that edge leaves TLR.
        trst_pulse();
        tck_cycle(1'($urandom_range(1)));
        trst_pulse();
      end else if (pick < 19) begin
        trst_held(1 + $urandom_range(MAX_HELD_EDGES - 1));
        tck_cycle(1'($urandom_range(1)));
        trst_pulse();
      end
      tck_cycle(1'($urandom_range(99) < tms_one_pct));
    end
    full_plan = 1'b0;
    if (wr_rst_edges > 0) wr_rst_release = 1;
    tms_bits(3, 1'b0);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_evt_src seed=%0d", seed);
    spec_constants_check();
    // Power-up: both resets assert with tck stopped, so the DUT state is
    // defined from the first edge on whatever its random initial value.
    #(TCK_HALF);
    trst_n = 1'b0;
    wr_rst = 1'b1;
    #(TCK_HALF);
    trst_n = 1'b1;
    directed_cases();
    random_cases();

    $display("COVER update_ir=%0d tms_reset=%0d trst=%0d dropped=%0d lost=%0d refused_reset=%0d",
             n_update_ir_written, n_tms_reset_written, n_trst_written, n_dropped_full,
             n_lost_written, n_refused_reset);
    $display("COVER lost_rst=%0d lost_old_rst=%0d rst_report_cleared=%0d old_report_kept=%0d",
             n_lost_rst_written, n_lost_old_rst_written, n_rst_report_cleared, n_old_report_kept);
    $display("COVER trst_no_entry=%0d trst_after_tlr_exit=%0d trst_held=%0d after_wr_rst=%0d",
             n_trst_no_entry, n_trst_after_tlr_exit, n_trst_held_written, n_entry_after_wr_rst);
    $display("COVER reentry_after_pulse=%0d reentry_after_held=%0d", n_reentry_after_pulse,
             n_reentry_after_held);
    if (n_update_ir_written < 50 || n_tms_reset_written < 20 || n_trst_written < 20 ||
        n_dropped_full < 20 || n_lost_written < 10 || n_refused_reset < 5 ||
        n_long_ir_values < 10 || n_trst_no_entry < 20 || n_trst_held_written < 10 ||
        n_entry_after_wr_rst < 2 || n_trst_after_tlr_exit < 5 || n_reentry_after_pulse < 10 ||
        n_reentry_after_held < 10 || n_lost_rst_written < 10 || n_lost_old_rst_written < 1 ||
        n_rst_report_cleared < 8 || n_old_report_kept < 1)
      fail("random stimulus did not reach every situation often enough");
    if (errors == 0) begin
      $display("PASS tb_evt_src seed=%0d edges=%0d", seed, edges);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_evt_src seed=%0d: %0d errors", seed, errors);
    end
  end

endmodule
