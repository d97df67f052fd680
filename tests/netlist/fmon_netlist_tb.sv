// Port-only top-level test of a vox_fmon gate netlist (ASAP7 cell models, Icarus,
// four-state, every flop from X). Expected values are the specification's:
// window and boundary timing, chain rule, CLEAR, LOSS, lost marking and record
// formats. +mode=test or +mode=reset_x.

`timescale 1ns / 1ps

module fmon_netlist_tb;

  // Default parameters and formats, from the specification.
  localparam integer WINDOW = 250;
  localparam integer LOW_LIMIT = 3800;
  localparam integer HIGH_LIMIT = 4200;
  localparam integer RESP_TIMEOUT = 16;
  localparam integer EXPECTED_COUNT = 4000;
  localparam integer LOSS_BOUND = WINDOW + RESP_TIMEOUT + 4;
  localparam [7:0] CFG_STATUS = 8'h10;
  localparam [7:0] CFG_READ_LATEST_COUNT = 8'h91;
  localparam [7:0] CFG_DISCARD = 8'h41;
  localparam [7:0] CFG_CLEAR = 8'h42;
  localparam [3:0] EVT_LOSS = 4'd3;
  localparam [3:0] EVT_CLEAR = 4'd4;
  localparam [3:0] EVT_CFG_ERROR = 4'd6;
  localparam [3:0] EVT_READBACK = 4'd7;
  localparam [3:0] EVT_RESTART = 4'd9;
  localparam [19:0] ERR_BAD_INDEX = 20'd1;
  localparam [19:0] ERR_CLEAR_REFUSED = 20'd7;
  localparam integer MAX_RECORDS = 16;

  // The defaults' clocks: clk_ref 25 MHz, clk_sys 400 MHz (16 per clk_ref
  // cycle, so E = 4000), at no fixed phase to each other.
  localparam real CLK_REF_HALF_NS = 20.0;
  localparam real CLK_REF_START_NS = 7.3;
  localparam real CLK_SYS_HALF_NS = 1.25;
  localparam integer WATCHDOG_REF_CYCLES = 2500;
  // Power-up, both resets from time 0 (no order is required). test: rst_sys
  // ends first, rst_ref later, so RESTART finds the record FIFO's write side
  // out of reset. reset_x: rst_ref for the minimum 4 clk_ref cycles and
  // rst_sys 3 clk_ref cycles longer, so RESTART is refused by the write side
  // in reset and the next reference-domain record carries lost.
  localparam integer TEST_SYS_RELEASE_REF = 4;
  localparam integer TEST_REF_RESET = 10;
  localparam integer MIN_REF_RESET = 4;
  localparam integer RESET_X_SYS_RELEASE_REF = 7;
  // clk_sys stops this many clk_ref cycles after the third boundary and
  // resumes this many after the fourth (after its LOSS).
  localparam integer STOP_AFTER_B3 = 100;
  localparam integer RESUME_AFTER_B4 = 60;
  localparam integer SETTLE = 30;

  reg clk_ref;
  reg rst_ref;
  reg clk_sys;
  reg rst_sys;
  wire fault;
  wire fault_sys;
  reg s_cfg_valid;
  wire s_cfg_ready;
  reg [31:0] s_cfg_data;
  wire m_evt_valid;
  reg m_evt_ready;
  wire [31:0] m_evt_data;

  vox_fmon dut (
      .clk_ref(clk_ref),
      .rst_ref(rst_ref),
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .fault(fault),
      .fault_sys(fault_sys),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data(s_cfg_data),
      .m_evt_valid(m_evt_valid),
      .m_evt_ready(m_evt_ready),
      .m_evt_data(m_evt_data)
  );

  reg reset_x_mode;
  integer errors;
  integer ref_edge;
  integer sys_cycle;
  reg sys_running;
  reg stop_level;
  reg checking;
  integer record_count;
  reg [31:0] records[0:MAX_RECORDS-1];
  real last_sys_rise_ns;

  task automatic fail(input [8*80-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR t=%0t ref_edge=%0d: %0s", $time, ref_edge, what);
    end
  endtask

  initial begin
    clk_ref = 1'b0;
    #(CLK_REF_START_NS);
    forever #(CLK_REF_HALF_NS) clk_ref = ~clk_ref;
  end

  // clk_sys runs while sys_running; stopped, it finishes its half cycle to
  // stop_level and holds there.
  initial begin
    clk_sys = 1'b0;
    forever begin
      #(CLK_SYS_HALF_NS);
      if (sys_running || clk_sys !== stop_level) begin
        clk_sys = ~clk_sys;
        if (clk_sys) last_sys_rise_ns = $realtime;
      end
    end
  end

  always @(posedge clk_ref) begin
    ref_edge <= ref_edge + 1;
    if (ref_edge > WATCHDOG_REF_CYCLES) begin
      $display("ERROR watchdog: %0d clk_ref cycles", ref_edge);
      $display("FAIL netlist-%0s", reset_x_mode ? "reset-x" : "test");
      $finish;
    end
  end
  always @(posedge clk_sys) sys_cycle <= sys_cycle + 1;

  // Every clk_sys cycle after reset, mid-cycle: control outputs known,
  // records taken where valid and ready hold before the edge. fault is also
  // checked on clk_ref, which runs while clk_sys is stopped.
  always @(negedge clk_sys) begin
    if (checking) begin
      if (^{fault, fault_sys, s_cfg_ready, m_evt_valid} === 1'bx) fail("control output X or Z");
      if (m_evt_valid === 1'b1 && ^m_evt_data === 1'bx) fail("m_evt_data X while valid");
      if (m_evt_valid === 1'b1 && m_evt_ready) begin
        if (record_count < MAX_RECORDS) records[record_count] <= m_evt_data;
        record_count <= record_count + 1;
      end
    end
  end
  always @(negedge clk_ref) if (checking && fault !== 1'b0 && fault !== 1'b1) fail("fault X or Z");

  // A back-pressure pattern on the record sink: low one cycle in four.
  always @(posedge clk_sys) m_evt_ready <= (sys_cycle % 4) != 3;

  task automatic ref_cycles(input integer count);
    integer i;
    begin
      for (i = 0; i < count; i = i + 1) @(posedge clk_ref);
    end
  endtask

  // Until the first mid-cycle after clk_ref edge number target.
  task automatic until_ref_edge(input integer target);
    begin
      @(negedge clk_ref);
      while (ref_edge < target) @(negedge clk_ref);
    end
  endtask

  task automatic sys_cycles(input integer count);
    integer i;
    begin
      for (i = 0; i < count; i = i + 1) @(posedge clk_sys);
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

  function automatic [31:0] record(input [3:0] kind, input [6:0] tag, input [19:0] value);
    record = {kind, 1'b0, tag, value};
  endfunction

  task automatic expect_record(input integer index, input [31:0] expected);
    begin
      if (record_count <= index) begin
        $display("ERROR record %0d missing, want %h", index, expected);
        errors = errors + 1;
      end else if (records[index] !== expected) begin
        $display("ERROR record %0d: got %h, want %h", index, records[index], expected);
        errors = errors + 1;
      end
    end
  endtask

  // A record whose value is a count: type and tag exact, value in range.
  task automatic expect_count_record(input integer index, input [3:0] kind, input lost,
                                     input [6:0] tag);
    begin
      if (record_count <= index) begin
        $display("ERROR record %0d missing, want type %0d", index, kind);
        errors = errors + 1;
      end else if (records[index][31:20] !== {kind, lost, tag} ||
                   records[index][19:0] < EXPECTED_COUNT - 1 ||
                   records[index][19:0] > EXPECTED_COUNT + 1) begin
        $display("ERROR record %0d: got %h, want type %0d tag %h and a count of %0d +- 1", index,
                 records[index], kind, tag, EXPECTED_COUNT);
        errors = errors + 1;
      end
    end
  endtask

  task automatic wait_records(input integer count);
    integer waited;
    begin
      waited = 0;
      while (record_count < count && waited < 400) begin
        @(posedge clk_sys);
        waited = waited + 1;
      end
      @(posedge clk_sys);
    end
  endtask

  integer release_edge;
  integer boundary_4;
  integer fault_edge;
  integer next_record;
  real loss_cycles;

  initial begin
    reset_x_mode = $test$plusargs("mode=reset_x");
    errors = 0;
    ref_edge = 0;
    sys_cycle = 0;
    sys_running = 1'b1;
    stop_level = reset_x_mode;
    checking = 1'b0;
    record_count = 0;
    last_sys_rise_ns = 0.0;
    rst_ref = 1'b1;
    rst_sys = 1'b1;
    s_cfg_valid = 1'b0;
    s_cfg_data = 32'd0;
    m_evt_ready = 1'b1;

    // Reset values by the end of each reset; from then on every control
    // output is checked known.
    if (reset_x_mode) begin
      until_ref_edge(MIN_REF_RESET);
      if (fault !== 1'b1) fail("fault not 1 during rst_ref");
      rst_ref = 1'b0;
      release_edge = ref_edge;
      until_ref_edge(RESET_X_SYS_RELEASE_REF);
    end else begin
      until_ref_edge(TEST_SYS_RELEASE_REF);
    end
    @(negedge clk_sys);
    if (fault !== 1'b1 || fault_sys !== 1'b1) fail("fault or fault_sys not 1 after rst_ref");
    if (s_cfg_ready !== 1'b0 || m_evt_valid !== 1'b0)
      fail("s_cfg_ready or m_evt_valid not 0 at the end of rst_sys");
    rst_sys  = 1'b0;
    checking = 1'b1;
    if (!reset_x_mode) begin
      until_ref_edge(TEST_REF_RESET);
      if (fault !== 1'b1) fail("fault not 1 during rst_ref");
      rst_ref = 1'b0;
      release_edge = ref_edge;
    end

    // RESTART on leaving rst_ref (test mode); in reset_x mode the FIFO
    // refused it, so the first reference-domain record below has lost set.
    next_record = 0;
    until_ref_edge(release_edge + 8);
    wait_records(1);
    if (!reset_x_mode) begin
      expect_record(0, record(EVT_RESTART, 7'd0, 20'd0));
      next_record = 1;
    end

    // Test mode, bad input: a write to the read-only STATUS is a bad index
    // (cfg_ctrl's CFG_ERROR) and DISCARD clears the poison; a CLEAR before
    // any judged window is refused by the reference domain (code 7).
    if (!reset_x_mode) begin
      cfg_write(CFG_STATUS, 24'd0);
      wait_records(next_record + 1);
      expect_record(next_record, record(EVT_CFG_ERROR, CFG_STATUS[6:0], ERR_BAD_INDEX));
      cfg_write(CFG_DISCARD, 24'd0);
      cfg_write(CFG_CLEAR, 24'd0);
      until_ref_edge(release_edge + WINDOW + SETTLE);
      wait_records(next_record + 2);
      expect_record(next_record + 1, record(EVT_CFG_ERROR, CFG_CLEAR[6:0], ERR_CLEAR_REFUSED));
      next_record = next_record + 2;
      if (fault !== 1'b1) fail("fault low before a judged window and an accepted CLEAR");
    end

    // Window 1 ends partial (never judged), window 2 is judged in range at a
    // nominal clk_sys: the latest count reads E +- 1 and CLEAR is accepted
    // with the judged count; fault falls, and window 3 gives no fault.
    until_ref_edge(release_edge + 2 * WINDOW + SETTLE);
    if (fault !== 1'b1) fail("fault low before CLEAR");
    cfg_write(CFG_READ_LATEST_COUNT, 24'd0);
    wait_records(next_record + 1);
    expect_count_record(next_record, EVT_READBACK, 1'b0, CFG_READ_LATEST_COUNT[6:0]);
    cfg_write(CFG_CLEAR, 24'd0);
    wait_records(next_record + 2);
    expect_count_record(next_record + 1, EVT_CLEAR, reset_x_mode, 7'd0);
    next_record = next_record + 2;
    until_ref_edge(release_edge + 3 * WINDOW + SETTLE);
    if (fault !== 1'b0 || fault_sys !== 1'b0)
      fail("fault or fault_sys not 0 after CLEAR at a nominal clk_sys");

    // clk_sys stops (low in test mode, high in reset_x mode): the fourth
    // boundary's count never comes, LOSS at that boundary + RESP_TIMEOUT
    // sets fault with clk_sys stopped; the LOSS record waits in the FIFO
    // until clk_sys resumes.
    until_ref_edge(release_edge + 3 * WINDOW + STOP_AFTER_B3);
    sys_running = 1'b0;
    boundary_4  = release_edge + 4 * WINDOW;
    fault_edge  = -1;
    while (fault_edge < 0 && ref_edge < boundary_4 + RESUME_AFTER_B4) begin
      @(negedge clk_ref);
      if (fault === 1'b1) fault_edge = ref_edge;
      else if (fault !== 1'b0) fail("fault X or Z while clk_sys is stopped");
    end
    loss_cycles = ($realtime - last_sys_rise_ns) / (2.0 * CLK_REF_HALF_NS);
    $display(
        "FIGURE netlist LOSS: fault %.1f clk_ref cycles after the last clk_sys rising edge (target <= W + RESP_TIMEOUT + 4 = %0d), at boundary + %0d (want + %0d)",
        loss_cycles, LOSS_BOUND, fault_edge - boundary_4, RESP_TIMEOUT);
    if (fault_edge < 0) fail("no fault after clk_sys stopped");
    else if (fault_edge != boundary_4 + RESP_TIMEOUT) fail("LOSS not at boundary + RESP_TIMEOUT");
    if (loss_cycles > LOSS_BOUND) fail("LOSS later than W + RESP_TIMEOUT + 4");
    until_ref_edge(boundary_4 + RESUME_AFTER_B4);
    sys_running = 1'b1;
    wait_records(next_record + 1);
    expect_record(next_record, record(EVT_LOSS, 7'd0, RESP_TIMEOUT[19:0]));
    next_record = next_record + 1;

    // After the LOSS the next window is not judged (chain rule) and the one
    // after it is, in range: no record, and fault stays set until a CLEAR.
    until_ref_edge(release_edge + 6 * WINDOW + SETTLE);
    sys_cycles(40);
    if (fault !== 1'b1 || fault_sys !== 1'b1) fail("fault or fault_sys not held after LOSS");
    if (record_count != next_record) begin
      $display("ERROR %0d records, want %0d", record_count, next_record);
      errors = errors + 1;
    end
    $display(
        "FIGURE netlist records: %0d, want %0d (%0s)", record_count, next_record,
        reset_x_mode ? "READBACK, CLEAR with lost (RESTART refused in write-side reset), LOSS" : "RESTART, CFG_ERROR bad index, CFG_ERROR clear refused, READBACK, CLEAR, LOSS");
    $display("%0s netlist-%0s: %0d errors, %0d clk_ref cycles", errors == 0 ? "PASS" : "FAIL",
             reset_x_mode ? "reset-x" : "test", errors, ref_edge);
    $finish;
  end

endmodule
