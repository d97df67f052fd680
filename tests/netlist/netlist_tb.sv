// Port-only top-level test of a vox_scan gate netlist (ASAP7 cell models, Icarus,
// four-state, every flop from X). Expected values are the specification's: pad
// mux table, trip bound, config and record formats. +mode=trip or +mode=reset_x.

`timescale 1ns / 1ps

module netlist_tb;

  // Default parameters and formats, from the specification.
  localparam integer N_BIDIR = 16;
  localparam integer N_IN = 4;
  localparam integer N_PINS = N_BIDIR + N_IN;
  localparam integer BSR_LEN = 3 * N_BIDIR + N_IN;
  localparam integer IR_LEN = 5;
  localparam [IR_LEN-1:0] EXTEST_OP = 5'b00110;
  localparam [IR_LEN-1:0] IR_CAPTURE = 5'b00001;
  localparam integer RESET_MIN_CYCLES = 4;
  localparam integer TRIP_MARGIN = 4;
  // A period of threshold - 4 must not trip, so no trip comes that early.
  localparam integer NO_TRIP_MARGIN = 4;
  localparam [7:0] CFG_SAFE_O = 8'h00;
  localparam [7:0] CFG_SAFE_OE = 8'h10;
  localparam [7:0] CFG_THRESHOLD = 8'h20;
  localparam [7:0] CFG_STATUS = 8'h30;
  localparam [7:0] CFG_COMMIT = 8'h40;
  localparam [7:0] CFG_DISCARD = 8'h41;
  localparam [3:0] EVT_UPDATE_IR = 4'd1;
  localparam [3:0] EVT_TAP_RESET = 4'd2;
  localparam [3:0] EVT_TRIP = 4'd3;
  localparam [3:0] EVT_RELEASE = 4'd4;
  localparam [3:0] EVT_COMMIT = 4'd5;
  localparam [3:0] EVT_CFG_ERROR = 4'd6;
  localparam [19:0] ERR_BAD_INDEX = 20'd1;
  localparam [19:0] CAUSE_SYSTEM_RESET = 20'd2;
  localparam [19:0] CAUSE_STALL = 20'd1;
  localparam [19:0] CAUSE_TMS = 20'd1;
  localparam integer MAX_RECORDS = 16;

  // 400 MHz clk_sys; tck at about f_clk_sys / 7.8, at no fixed phase to it.
  localparam real CLK_SYS_HALF_NS = 1.25;
  localparam real TCK_HALF_NS = 9.73;
  localparam real TCK_START_NS = 3.17;
  localparam integer WATCHDOG_CYCLES = 20000;

  // Test stimulus: core values, a BSR pattern and a configured safe set
  // that differ from one another on every pin.
  localparam [N_BIDIR-1:0] CORE_O = 16'h3C5A;
  localparam [N_BIDIR-1:0] CORE_OE = 16'hF00F;
  localparam [N_PINS-1:0] PAD_I = 20'h9_6C3A;
  localparam [N_BIDIR-1:0] UPD_O = 16'hA5F0;
  localparam [N_BIDIR-1:0] UPD_OE = 16'h0FF3;
  localparam [N_BIDIR-1:0] TRIP_SAFE_O = 16'h5A0F;
  localparam [N_BIDIR-1:0] TRIP_SAFE_OE = 16'hCC33;

  reg tck;
  reg trst_n;
  reg tms;
  reg tdi;
  wire tdo;
  wire tdo_oe;
  reg clk_sys;
  reg rst_sys;
  reg [N_BIDIR-1:0] core_o;
  reg [N_BIDIR-1:0] core_oe;
  wire [N_PINS-1:0] core_i;
  wire [N_BIDIR-1:0] pad_o;
  wire [N_BIDIR-1:0] pad_oe;
  reg [N_PINS-1:0] pad_i;
  reg s_cfg_valid;
  wire s_cfg_ready;
  reg [31:0] s_cfg_data;
  wire m_evt_valid;
  reg m_evt_ready;
  wire [31:0] m_evt_data;
  wire guard_tripped;

  vox_scan dut (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_oe(tdo_oe),
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .core_o(core_o),
      .core_oe(core_oe),
      .core_i(core_i),
      .pad_o(pad_o),
      .pad_oe(pad_oe),
      .pad_i(pad_i),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data(s_cfg_data),
      .m_evt_valid(m_evt_valid),
      .m_evt_ready(m_evt_ready),
      .m_evt_data(m_evt_data),
      .guard_tripped(guard_tripped)
  );

  reg reset_x_mode;
  integer threshold;
  reg [N_BIDIR-1:0] safe_o;
  reg [N_BIDIR-1:0] safe_oe;
  integer errors;
  integer cycle;
  reg checking;
  integer record_count;
  reg [31:0] records[0:MAX_RECORDS-1];
  real last_tck_rise_ns;
  integer edges_since_tck_rise;

  // Expected pins: core, update latches, safe set, or not checked while they
  // change over.
  localparam integer PINS_CORE = 0;
  localparam integer PINS_TEST = 1;
  localparam integer PINS_SAFE = 2;
  localparam integer PINS_ANY = 3;
  integer pins_expected;

  task automatic fail(input [8*80-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR t=%0t cycle=%0d: %0s", $time, cycle, what);
    end
  endtask

  always #(CLK_SYS_HALF_NS) clk_sys = ~clk_sys;

  always @(posedge clk_sys) begin
    cycle <= cycle + 1;
    edges_since_tck_rise <= edges_since_tck_rise + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d clk_sys cycles", cycle);
      $display("FAIL netlist-%0s", reset_x_mode ? "reset-x" : "test");
      $finish;
    end
  end

  // Every clk_sys cycle after reset, mid-cycle (the zero-delay netlist
  // changes at the edge): control outputs known, pins as expected, records
  // taken where valid and ready hold before the edge.
  always @(negedge clk_sys) begin
    if (checking) begin
      if (^{tdo_oe, pad_o, pad_oe, s_cfg_ready, m_evt_valid, guard_tripped, core_i} === 1'bx)
        fail("control output X or Z");
      if (tdo_oe === 1'b1 && ^tdo === 1'bx) fail("tdo X while tdo_oe");
      if (m_evt_valid === 1'b1 && ^m_evt_data === 1'bx) fail("m_evt_data X while valid");
      if (core_i !== pad_i) fail("core_i differs from pad_i");
      case (pins_expected)
        PINS_CORE: if (pad_o !== core_o || pad_oe !== core_oe) fail("pins differ from core");
        PINS_TEST:
        if (pad_o !== UPD_O || pad_oe !== UPD_OE) fail("pins differ from update latches");
        PINS_SAFE: begin
          if (pad_o !== safe_o || pad_oe !== safe_oe) fail("pins differ from the safe set");
          if (tdo_oe !== 1'b0) fail("tdo_oe high under override");
        end
        default: ;
      endcase
      if (m_evt_valid === 1'b1 && m_evt_ready) begin
        if (record_count < MAX_RECORDS) records[record_count] <= m_evt_data;
        record_count <= record_count + 1;
      end
    end
  end

  // A back-pressure pattern on the record sink: low one cycle in four.
  always @(posedge clk_sys) m_evt_ready <= (cycle % 4) != 3;

  task automatic sys_cycles(input integer count);
    integer i;
    begin
      for (i = 0; i < count; i = i + 1) @(posedge clk_sys);
    end
  endtask

  // One tck period: tms/tdi change after the falling edge, tdo and tdo_oe
  // are sampled at the rising edge (as a tester does).
  reg sampled_tdo_oe;
  task automatic tck_cycle(input tms_value, input tdi_value, output tdo_value);
    begin
      tms = tms_value;
      tdi = tdi_value;
      #(TCK_HALF_NS);
      tdo_value = tdo;
      sampled_tdo_oe = tdo_oe;
      tck = 1'b1;
      last_tck_rise_ns = $realtime;
      edges_since_tck_rise = 0;
      #(TCK_HALF_NS) tck = 1'b0;
    end
  endtask

  task automatic tck_tms(input tms_value);
    reg ignored;
    begin
      tck_cycle(tms_value, 1'b0, ignored);
    end
  endtask

  // From Run-Test/Idle: shift an IR or DR value LSB first, return what came
  // out, end in Run-Test/Idle through Update-xR.
  task automatic tap_scan(input is_ir, input integer length, input [63:0] data_in,
                          output [63:0] data_out);
    integer i;
    reg bit_out;
    begin
      data_out = 64'd0;
      tck_tms(1'b1);  // Select-DR
      if (is_ir) tck_tms(1'b1);  // Select-IR
      tck_tms(1'b0);  // Capture
      tck_tms(1'b0);  // Shift
      for (i = 0; i < length; i = i + 1) begin
        tck_cycle(i == length - 1, data_in[i], bit_out);
        if (sampled_tdo_oe !== 1'b1) fail("tdo_oe low in Shift");
        data_out[i] = bit_out;
      end
      tck_tms(1'b1);  // Exit1 -> Update
      tck_tms(1'b0);  // Update -> Run-Test/Idle
    end
  endtask

  // ready comes from flops only, so its mid-cycle value is the one the next
  // edge sees.
  task automatic cfg_write(input [7:0] index, input [23:0] value);
    reg ready_before_edge;
    begin
      @(negedge clk_sys);
      s_cfg_valid = 1'b1;
      s_cfg_data = {index, value};
      ready_before_edge = s_cfg_ready;
      @(posedge clk_sys);
      while (ready_before_edge !== 1'b1) begin
        @(negedge clk_sys);
        ready_before_edge = s_cfg_ready;
        @(posedge clk_sys);
      end
      @(negedge clk_sys);
      s_cfg_valid = 1'b0;
      s_cfg_data  = 32'd0;
    end
  endtask

  function automatic [31:0] record(input [3:0] kind, input [19:0] value);
    record = {kind, 1'b0, 7'd0, value};
  endfunction

  task automatic expect_record(input integer index, input [31:0] expected);
    begin
      if (record_count <= index) fail("record missing");
      else if (records[index] !== expected) begin
        $display("ERROR record %0d: got %h, want %h", index, records[index], expected);
        errors = errors + 1;
      end
    end
  endtask

  task automatic wait_records(input integer count);
    integer waited;
    begin
      waited = 0;
      while (record_count < count && waited < 200) begin
        @(posedge clk_sys);
        waited = waited + 1;
      end
      @(posedge clk_sys);
    end
  endtask

  integer i;
  integer next_record;
  integer trip_edges;
  real trip_ns;
  reg [63:0] scan_out;
  reg [63:0] bsr_in;
  reg [63:0] bsr_capture;
  reg ignored_tdo;

  initial begin
    reset_x_mode = $test$plusargs("mode=reset_x");
    errors = 0;
    cycle = 0;
    checking = 1'b0;
    record_count = 0;
    pins_expected = PINS_CORE;
    edges_since_tck_rise = 0;
    last_tck_rise_ns = 0.0;
    // reset_x: the minimum reset with TCK stopped and the reset safe set (all
    // zeros); trip: a configured safe set and TCK running during reset.
    threshold = reset_x_mode ? 64 : 100;
    safe_o = reset_x_mode ? {N_BIDIR{1'b0}} : TRIP_SAFE_O;
    safe_oe = reset_x_mode ? {N_BIDIR{1'b0}} : TRIP_SAFE_OE;

    clk_sys = 1'b0;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b0;
    rst_sys = 1'b1;
    core_o = CORE_O;
    core_oe = CORE_OE;
    pad_i = PAD_I;
    s_cfg_valid = 1'b0;
    s_cfg_data = 32'd0;
    m_evt_ready = 1'b1;

    if (reset_x_mode) begin
      sys_cycles(RESET_MIN_CYCLES);
    end else begin
      #(TCK_START_NS);
      for (i = 0; i < 4; i = i + 1) tck_tms(1'b1);
      sys_cycles(RESET_MIN_CYCLES);
    end
    // Reset values, held while both resets are asserted, by the end of the
    // minimum reset (the pins are not test-owned: trst_n cleared EXTEST).
    @(negedge clk_sys);
    if (s_cfg_ready !== 1'b0 || m_evt_valid !== 1'b0 || guard_tripped !== 1'b0)
      fail("s_cfg_ready, m_evt_valid or guard_tripped not 0 at the end of reset");
    if (tdo !== 1'b0 || tdo_oe !== 1'b0) fail("tdo or tdo_oe not 0 at the end of reset");
    if (pad_o !== core_o || pad_oe !== core_oe || core_i !== pad_i)
      fail("pins not with the core at the end of reset");
    rst_sys = 1'b0;
    trst_n  = 1'b1;
    @(posedge clk_sys);
    @(posedge clk_sys);
    @(negedge clk_sys);
    checking = 1'b1;
    if (s_cfg_ready !== 1'b1) fail("s_cfg_ready not high after reset");
    if (guard_tripped !== 1'b0 || m_evt_valid !== 1'b0 || tdo_oe !== 1'b0)
      fail("guard_tripped, m_evt_valid or tdo_oe not low after reset");

    // Trip mode, bad input first: a write to the read-only STATUS is a bad
    // index (CFG_ERROR, tag = index) and poisons the shadow; DISCARD clears
    // the poison without a record. Then the threshold (and in trip mode the
    // safe set) to the shadow, and COMMIT.
    next_record = 0;
    if (!reset_x_mode) begin
      cfg_write(CFG_STATUS, 24'd0);
      wait_records(1);
      expect_record(0, {EVT_CFG_ERROR, 1'b0, CFG_STATUS[6:0], ERR_BAD_INDEX});
      cfg_write(CFG_DISCARD, 24'd0);
      next_record = 1;
      cfg_write(CFG_SAFE_O, {8'd0, TRIP_SAFE_O});
      cfg_write(CFG_SAFE_OE, {8'd0, TRIP_SAFE_OE});
    end
    cfg_write(CFG_THRESHOLD, threshold[23:0]);
    cfg_write(CFG_COMMIT, 24'd0);
    wait_records(next_record + 1);
    expect_record(next_record, record(EVT_COMMIT, 20'd1));
    next_record = next_record + 1;

    // EXTEST: IR capture reads 00001 (guard not tripped); then a DR scan
    // loads the update latches and reads back what Capture-DR took.
    for (i = 0; i < 5; i = i + 1) tck_tms(1'b1);
    tck_tms(1'b0);
    pins_expected = PINS_ANY;
    tap_scan(1'b1, IR_LEN, {59'd0, EXTEST_OP}, scan_out);
    if (scan_out[IR_LEN-1:0] !== IR_CAPTURE) fail("IR capture pattern");
    bsr_in = 64'd0;
    bsr_capture = 64'd0;
    for (i = 0; i < N_BIDIR; i = i + 1) begin
      bsr_in[3*i] = UPD_O[i];
      bsr_in[3*i+1] = UPD_OE[i];
      bsr_capture[3*i] = CORE_O[i];
      bsr_capture[3*i+1] = CORE_OE[i];
      bsr_capture[3*i+2] = PAD_I[i];
    end
    for (i = 0; i < N_IN; i = i + 1) bsr_capture[3*N_BIDIR+i] = PAD_I[N_BIDIR+i];
    tap_scan(1'b0, BSR_LEN, bsr_in, scan_out);
    if (scan_out[BSR_LEN-1:0] !== bsr_capture[BSR_LEN-1:0]) fail("BSR capture under EXTEST");
    pins_expected = PINS_TEST;

    // TCK stops (low in trip mode, high in reset_x mode) with the pins
    // test-owned: the guard must trip within threshold + 4 cycles of the last
    // rising edge, not before threshold - 4.
    if (reset_x_mode) begin
      #(TCK_HALF_NS) tck = 1'b1;
      last_tck_rise_ns = $realtime;
      edges_since_tck_rise = 0;
    end
    trip_edges = -1;
    while (trip_edges < 0 && edges_since_tck_rise <= threshold + TRIP_MARGIN + 2) begin
      @(posedge clk_sys);
      #0.01;
      if (pad_o === safe_o && pad_oe === safe_oe && guard_tripped === 1'b1) begin
        trip_edges = edges_since_tck_rise;
        trip_ns = $realtime - last_tck_rise_ns;
        pins_expected = PINS_SAFE;
      end
    end
    $display(
        "FIGURE netlist trip latency after the last tck rising edge: %0d clk_sys edges (%.2f cycles), threshold %0d, target <= threshold + %0d, >= threshold - %0d",
        trip_edges, trip_ns / (2.0 * CLK_SYS_HALF_NS), threshold, TRIP_MARGIN, NO_TRIP_MARGIN);
    if (trip_edges < 0) fail("no trip within threshold + 6 edges");
    else if (trip_ns > (threshold + TRIP_MARGIN) * 2.0 * CLK_SYS_HALF_NS)
      fail("trip later than threshold + 4 cycles");
    else if (trip_ns <= (threshold - NO_TRIP_MARGIN) * 2.0 * CLK_SYS_HALF_NS)
      fail("trip at or before threshold - 4 cycles");
    wait_records(next_record + 2);
    expect_record(next_record, record(EVT_UPDATE_IR, {15'd0, EXTEST_OP}));
    expect_record(next_record + 1, record(EVT_TRIP, CAUSE_STALL));
    next_record = next_record + 2;

    // Trip mode, reset in operation: rst_sys while tripped with EXTEST still
    // owning the pins. The override follows the owned level, the config
    // reloads (safe set = the reset set, all zeros), guard_tripped reads 0;
    // at release the guard trips again, cause system reset.
    if (!reset_x_mode) begin
      pins_expected = PINS_ANY;
      @(negedge clk_sys);
      rst_sys = 1'b1;
      @(posedge clk_sys);
      #0.01;
      safe_o = {N_BIDIR{1'b0}};
      safe_oe = {N_BIDIR{1'b0}};
      pins_expected = PINS_SAFE;
      for (i = 1; i < RESET_MIN_CYCLES; i = i + 1) begin
        @(negedge clk_sys);
        if (guard_tripped !== 1'b0 || m_evt_valid !== 1'b0 || s_cfg_ready !== 1'b0)
          fail("guard_tripped, m_evt_valid or s_cfg_ready not 0 during rst_sys");
      end
      @(negedge clk_sys);
      rst_sys = 1'b0;
      wait_records(next_record + 1);
      expect_record(next_record, record(EVT_TRIP, CAUSE_SYSTEM_RESET));
      next_record = next_record + 1;
      if (guard_tripped !== 1'b1) fail("guard_tripped not high after rst_sys while owned");
    end

    // Tripped, TCK resumes into Shift-DR: the override holds and keeps
    // tdo_oe low. Then Test-Logic-Reset by TMS releases.
    if (reset_x_mode) #(TCK_HALF_NS) tck = 1'b0;
    tck_tms(1'b0);
    tck_tms(1'b1);
    tck_tms(1'b0);
    for (i = 0; i < 4; i = i + 1) begin
      tck_cycle(1'b0, 1'b1, ignored_tdo);
      if (sampled_tdo_oe !== 1'b0) fail("tdo_oe high in Shift-DR while tripped");
    end
    for (i = 0; i < 4; i = i + 1) tck_tms(1'b1);  // Exit1, Update, Select-DR, Select-IR
    // The rising edge into Test-Logic-Reset hands the pins back once the
    // guard has seen it (a synchronizer and the guard's state flop later).
    pins_expected = PINS_ANY;
    tck_tms(1'b1);
    sys_cycles(4);
    pins_expected = PINS_CORE;
    for (i = 0; i < 3; i = i + 1) tck_tms(1'b1);
    sys_cycles(20);
    if (guard_tripped !== 1'b0) fail("guard_tripped still high after Test-Logic-Reset");
    wait_records(next_record + 2);
    sys_cycles(40);
    // RELEASE (guard) and TAP_RESET (FIFO) come from two sources whose
    // relative order the specification leaves open.
    if (record_count != next_record + 2) begin
      $display("ERROR %0d records, want %0d", record_count, next_record + 2);
      errors = errors + 1;
    end else if (!((records[next_record] === record(
            EVT_RELEASE, 20'd0
        ) && records[next_record+1] === record(
            EVT_TAP_RESET, CAUSE_TMS
        )) || (records[next_record+1] === record(
            EVT_RELEASE, 20'd0
        ) && records[next_record] === record(
            EVT_TAP_RESET, CAUSE_TMS
        )))) begin
      $display("ERROR release records %h %h", records[next_record], records[next_record+1]);
      errors = errors + 1;
    end
    $display(
        "FIGURE netlist records: %0d, want %0d (%0s)", record_count, next_record + 2,
        reset_x_mode ? "COMMIT, UPDATE_IR, TRIP, RELEASE, TAP_RESET" : "CFG_ERROR, COMMIT, UPDATE_IR, TRIP stall, TRIP system reset, RELEASE, TAP_RESET");
    $display("%0s netlist-%0s: %0d errors, %0d clk_sys cycles", errors == 0 ? "PASS" : "FAIL",
             reset_x_mode ? "reset-x" : "test", errors, cycle);
    $finish;
  end

endmodule
