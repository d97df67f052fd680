// Port-only top-level test of a vox_xchk gate netlist (ASAP7 cell models, Icarus,
// four-state, every flop from X). Expected values come from a cycle model of the
// specification (compare, output precedence, leaky bucket, record formats).
// +mode=test or +mode=reset_x.

`timescale 1ns / 1ps

module xchk_netlist_tb;

  // Default parameters and formats, from the specification.
  localparam integer N_PINS = 16;
  localparam [N_PINS-1:0] RESET_SAFE_O = 16'h0000;
  localparam [N_PINS-1:0] RESET_SAFE_OE = 16'h0000;
  localparam integer RESET_WEIGHT = 4;
  localparam integer RESET_LIMIT = 32;
  localparam integer COUNT_MAX = 65535;
  localparam [7:0] CFG_SAFE_O_BANK0 = 8'h00;
  localparam [7:0] CFG_SAFE_OE_BANK0 = 8'h10;
  localparam [7:0] CFG_WEIGHT = 8'h20;
  localparam [7:0] CFG_READ_WEIGHT = 8'hA0;
  localparam [7:0] CFG_STATUS = 8'h30;
  localparam [7:0] CFG_COMMIT = 8'h40;
  localparam [7:0] CFG_DISCARD = 8'h41;
  localparam [7:0] CFG_SELFTEST = 8'h42;
  localparam [3:0] EVT_MISMATCH = 4'd1;
  localparam [3:0] EVT_FAULT = 4'd2;
  localparam [3:0] EVT_SELFTEST_PASS = 4'd3;
  localparam [3:0] EVT_COMMIT = 4'd5;
  localparam [3:0] EVT_CFG_ERROR = 4'd6;
  localparam [3:0] EVT_READBACK = 4'd7;
  localparam [19:0] ERR_BAD_INDEX = 20'd1;
  localparam [19:0] ERR_LOCKED = 20'd4;
  localparam [6:0] CAUSE_LIMIT = 7'd1;
  localparam integer RESET_MIN_CYCLES = 1;
  localparam integer MAX_RECORDS = 16;

  localparam real CLK_SYS_HALF_NS = 1.25;
  localparam integer WATCHDOG_CYCLES = 20000;

  // Test stimulus: a configured safe set that differs from the reset set, the
  // pins that disagree in each mode and the pin the self-test injects.
  localparam [N_PINS-1:0] TEST_SAFE_O = 16'h5A3C;
  localparam [N_PINS-1:0] TEST_SAFE_OE = 16'hC3F0;
  localparam integer TEST_PIN = 3;
  localparam integer RESET_X_PIN = 12;
  localparam integer SELFTEST_PIN = 5;
  localparam integer AGREE_CYCLES = 200;

  reg clk_sys;
  reg rst_sys;
  reg [N_PINS-1:0] a_o;
  reg [N_PINS-1:0] a_oe;
  reg [N_PINS-1:0] b_o;
  reg [N_PINS-1:0] b_oe;
  wire [N_PINS-1:0] out_o;
  wire [N_PINS-1:0] out_oe;
  wire fault;
  reg s_cfg_valid;
  wire s_cfg_ready;
  reg [31:0] s_cfg_data;
  wire m_evt_valid;
  reg m_evt_ready;
  wire [31:0] m_evt_data;

  vox_xchk dut (
      .clk_sys(clk_sys),
      .rst_sys(rst_sys),
      .a_o(a_o),
      .a_oe(a_oe),
      .b_o(b_o),
      .b_oe(b_oe),
      .out_o(out_o),
      .out_oe(out_oe),
      .fault(fault),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data(s_cfg_data),
      .m_evt_valid(m_evt_valid),
      .m_evt_ready(m_evt_ready),
      .m_evt_data(m_evt_data)
  );

  reg reset_x_mode;
  integer errors;
  integer cycle;
  reg checking;
  integer record_count;
  reg [31:0] records[0:MAX_RECORDS-1];
  integer seed;

  // Model of the specification: output flops, the stage-1 disagreement flag,
  // counter and fault latch; the safe set the tb has committed.
  reg [N_PINS-1:0] model_out_o;
  reg [N_PINS-1:0] model_out_oe;
  reg model_fault;
  integer model_count;
  reg model_stage_disc;
  reg [N_PINS-1:0] model_safe_o;
  reg [N_PINS-1:0] model_safe_oe;
  integer first_disagree_cycle;
  integer fault_cycle;

  task automatic fail(input [8*80-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR t=%0t cycle=%0d: %0s", $time, cycle, what);
    end
  endtask

  always #(CLK_SYS_HALF_NS) clk_sys = ~clk_sys;

  always @(posedge clk_sys) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d clk_sys cycles", cycle);
      $display("FAIL netlist-%0s", reset_x_mode ? "reset-x" : "test");
      $finish;
    end
  end

  // The model steps at every edge on the inputs the edge samples (the tb
  // drives them mid-cycle). SKEW is 0, so every compare is valid.
  integer next_count;
  reg [N_PINS-1:0] disagree;
  always @(posedge clk_sys) begin
    disagree = (a_o ^ b_o) | (a_oe ^ b_oe);
    if (rst_sys) begin
      model_out_o = RESET_SAFE_O;
      model_out_oe = RESET_SAFE_OE;
      model_fault = 1'b0;
      model_count = 0;
      model_stage_disc = 1'b0;
    end else begin
      if (model_stage_disc) next_count = model_count + RESET_WEIGHT;
      else next_count = model_count - 1;
      if (next_count > COUNT_MAX) next_count = COUNT_MAX;
      if (next_count < 0) next_count = 0;
      if (!model_fault && next_count >= RESET_LIMIT) begin
        model_fault = 1'b1;
        fault_cycle = cycle;
      end
      if (model_fault) begin
        model_out_o  = model_safe_o;
        model_out_oe = model_safe_oe;
      end else begin
        model_out_o  = (b_o & ~disagree) | (model_safe_o & disagree);
        model_out_oe = (b_oe & ~disagree) | (model_safe_oe & disagree);
      end
      if (disagree != 0 && first_disagree_cycle < 0) first_disagree_cycle = cycle;
      model_stage_disc = disagree != 0;
      model_count = next_count;
    end
  end

  // Every cycle after reset, mid-cycle (the zero-delay netlist changes at the
  // edge): control outputs known and equal to the model; records taken where
  // valid and ready hold before the edge.
  always @(negedge clk_sys) begin
    if (checking) begin
      if (^{out_o, out_oe, fault, s_cfg_ready, m_evt_valid} === 1'bx) fail("control output X or Z");
      if (m_evt_valid === 1'b1 && ^m_evt_data === 1'bx) fail("m_evt_data X while valid");
      if (out_o !== model_out_o || out_oe !== model_out_oe) begin
        fail("pins differ from the model");
        if (errors <= 20)
          $display("  out_o %h out_oe %h, model %h %h", out_o, out_oe, model_out_o, model_out_oe);
      end
      if (fault !== model_fault) fail("fault differs from the model");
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

  // Channels for the next edge, driven mid-cycle: A equal to B, or A's o
  // inverted on the pins of flip_o.
  task automatic drive(input [N_PINS-1:0] value_o, input [N_PINS-1:0] value_oe,
                       input [N_PINS-1:0] flip_o);
    begin
      @(negedge clk_sys);
      b_o  = value_o;
      b_oe = value_oe;
      a_o  = value_o ^ flip_o;
      a_oe = value_oe;
    end
  endtask

  task automatic agree_random(input integer count);
    integer i;
    begin
      for (i = 0; i < count; i = i + 1) drive($random(seed), $random(seed), {N_PINS{1'b0}});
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

  // MISMATCH value for a disagreement on o only (specification, Events).
  function automatic [19:0] mismatch_value(input integer pin, input a_bit_o, input b_bit_o,
                                           input b_bit_oe);
    mismatch_value = {4'd0, pin[7:0], 1'b0, 1'b0, b_bit_oe, b_bit_o, b_bit_oe, a_bit_o, 1'b0, 1'b1};
  endfunction

  integer i;
  integer next_record;
  integer pin;
  integer latch_edges;
  reg [N_PINS-1:0] hold_o;
  reg [N_PINS-1:0] hold_oe;

  initial begin
    reset_x_mode = $test$plusargs("mode=reset_x");
    seed = reset_x_mode ? 7 : 3;
    errors = 0;
    cycle = 0;
    checking = 1'b0;
    record_count = 0;
    first_disagree_cycle = -1;
    fault_cycle = -1;
    model_safe_o = RESET_SAFE_O;
    model_safe_oe = RESET_SAFE_OE;
    pin = reset_x_mode ? RESET_X_PIN : TEST_PIN;

    clk_sys = 1'b0;
    rst_sys = 1'b1;
    a_o = 16'h1234;
    a_oe = 16'hFFFF;
    b_o = 16'h1234;
    b_oe = 16'hFFFF;
    s_cfg_valid = 1'b0;
    s_cfg_data = 32'd0;
    m_evt_ready = 1'b1;

    // reset_x: rst_sys for the one edge the specification requires; test: a
    // few cycles. Reset values by the end of reset.
    sys_cycles(reset_x_mode ? RESET_MIN_CYCLES : 4);
    @(negedge clk_sys);
    if (out_o !== RESET_SAFE_O || out_oe !== RESET_SAFE_OE || fault !== 1'b0)
      fail("pins or fault not at their reset values at the end of reset");
    if (s_cfg_ready !== 1'b0 || m_evt_valid !== 1'b0)
      fail("s_cfg_ready or m_evt_valid not 0 at the end of reset");
    rst_sys  = 1'b0;
    checking = 1'b1;

    // Agreeing channels pass through one cycle later (checked every cycle).
    agree_random(AGREE_CYCLES);

    // Test mode: a bad index (CFG_ERROR, tag = index) poisons the shadow;
    // DISCARD clears it without a record. A configured safe set and COMMIT,
    // a READ of the weight, and a self-test of one pin with the channels
    // held (the injected pin holds its output, which then equals B).
    next_record = 0;
    if (!reset_x_mode) begin
      cfg_write(CFG_STATUS, 24'd0);
      wait_records(1);
      expect_record(0, record(EVT_CFG_ERROR, CFG_STATUS[6:0], ERR_BAD_INDEX));
      cfg_write(CFG_DISCARD, 24'd0);
      cfg_write(CFG_SAFE_O_BANK0, {8'd0, TEST_SAFE_O});
      cfg_write(CFG_SAFE_OE_BANK0, {8'd0, TEST_SAFE_OE});
      cfg_write(CFG_COMMIT, 24'd0);
      wait_records(2);
      expect_record(1, record(EVT_COMMIT, 7'd0, 20'd1));
      model_safe_o  = TEST_SAFE_O;
      model_safe_oe = TEST_SAFE_OE;
      cfg_write(CFG_READ_WEIGHT, 24'd0);
      wait_records(3);
      expect_record(2, record(EVT_READBACK, CFG_WEIGHT[6:0], RESET_WEIGHT[19:0]));
      agree_random(AGREE_CYCLES);
      cfg_write(CFG_SELFTEST, SELFTEST_PIN[23:0]);
      wait_records(4);
      expect_record(3, record(EVT_SELFTEST_PASS, SELFTEST_PIN[6:0], {4'd0, SELFTEST_PIN[7:0], 8'h03}
                    ));
      next_record = 4;
      agree_random(AGREE_CYCLES);
    end

    // A persistent disagreement on one pin: that pin safe at once, the fault
    // latched ceil(L / W) compares later with every pin safe, MISMATCH and
    // FAULT records.
    hold_o = $random(seed);
    hold_oe = $random(seed);
    first_disagree_cycle = -1;
    for (i = 0; i < 2 * RESET_LIMIT && fault_cycle < 0; i = i + 1) drive(hold_o, hold_oe, 1 << pin);
    drive(hold_o, hold_oe, 1 << pin);
    latch_edges = fault_cycle - first_disagree_cycle;
    $display(
        "FIGURE netlist fault latch: %0d compare edges after the first disagreement (pin %0d), want ceil(L / W) = %0d",
        latch_edges, pin, (RESET_LIMIT + RESET_WEIGHT - 1) / RESET_WEIGHT);
    if (latch_edges != (RESET_LIMIT + RESET_WEIGHT - 1) / RESET_WEIGHT)
      fail("fault latch edge differs from ceil(L / W)");
    if (fault !== 1'b1) fail("fault not latched");
    wait_records(next_record + 2);
    expect_record(
        next_record, record(
        EVT_MISMATCH, pin[6:0], mismatch_value(pin, ~hold_o[pin], hold_o[pin], hold_oe[pin])));
    expect_record(next_record + 1, record(EVT_FAULT, CAUSE_LIMIT, RESET_LIMIT[19:0]));
    next_record = next_record + 2;

    // Channels agree again: the latch holds every pin safe. Test mode: a
    // COMMIT while latched is refused as locked; then rst_sys in operation
    // clears the latch, the safe set returns to the reset set and agreeing
    // channels pass through again.
    agree_random(AGREE_CYCLES);
    if (!reset_x_mode) begin
      cfg_write(CFG_COMMIT, 24'd0);
      wait_records(next_record + 1);
      expect_record(next_record, record(EVT_CFG_ERROR, CFG_COMMIT[6:0], ERR_LOCKED));
      next_record = next_record + 1;
      checking = 1'b0;
      @(negedge clk_sys);
      rst_sys = 1'b1;
      model_safe_o = RESET_SAFE_O;
      model_safe_oe = RESET_SAFE_OE;
      sys_cycles(2);
      @(negedge clk_sys);
      rst_sys  = 1'b0;
      checking = 1'b1;
      agree_random(AGREE_CYCLES);
      if (fault !== 1'b0) fail("fault still latched after rst_sys");
    end
    sys_cycles(40);
    if (record_count != next_record) begin
      $display("ERROR %0d records, want %0d", record_count, next_record);
      errors = errors + 1;
    end
    $display(
        "FIGURE netlist records: %0d, want %0d (%0s)", record_count, next_record,
        reset_x_mode ? "MISMATCH, FAULT" : "CFG_ERROR bad index, COMMIT, READBACK, SELFTEST_PASS, MISMATCH, FAULT, CFG_ERROR locked");
    $display("%0s netlist-%0s: %0d errors, %0d clk_sys cycles", errors == 0 ? "PASS" : "FAIL",
             reset_x_mode ? "reset-x" : "test", errors, cycle);
    $finish;
  end

endmodule
