// Unit test of vox_xchk_bucket against the specification's discrepancy
// counter and fault latch and its record path: a cycle model of the counter
// (disc_seen: mismatch_any or a flag outside the check mask), the latch and
// its cause, the MISMATCH and FAULT slots and the lost flag, with random
// weights and limits, self-test failures, a random record sink and rst_sys
// in operation, at 16 and 20 pins. Inputs where the two paths into
// disc_seen disagree break the bound checker's working-block rule; they are
// tested on the whole block by unit-xchk_stuck and unit-xchk_bucket_pin0.

module xchk_bucket_bench #(
    parameter int N_PINS = 16,
    parameter int RUN_CYCLES = 60000
) (
    output bit done,
    output int errors
);

  `include "vox_xchk_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MAX_FAIL_LINES = 30;
  localparam int COUNT_MAX = 65535;
  localparam int SEGMENT_CYCLES = 400;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic mismatch_any = 1'b0;
  logic [N_PINS-1:0] diff_o = '0;
  logic [N_PINS-1:0] diff_oe = '0;
  logic [N_PINS-1:0] stage_b_o = '0;
  logic [N_PINS-1:0] stage_b_oe = '0;
  logic [N_PINS-1:0] check_mask = '0;
  logic selftest_fail = 1'b0;
  logic [7:0] weight = 8'd4;
  logic [15:0] limit = 16'd32;
  logic [15:0] fault_level = 16'd28;
  logic m_rec_ready = 1'b0;
  wire force_safe;
  wire fault;
  wire [1:0] fault_cause;
  wire [15:0] disc_count;
  wire m_rec_valid;
  wire [31:0] m_rec_data;

  vox_xchk_bucket #(
      .N_PINS(N_PINS)
  ) u_dut (
      .clk_sys      (clk_sys),
      .rst_sys      (rst_sys),
      .mismatch_any (mismatch_any),
      .diff_o       (diff_o),
      .diff_oe      (diff_oe),
      .stage_b_o    (stage_b_o),
      .stage_b_oe   (stage_b_oe),
      .check_mask   (check_mask),
      .selftest_fail(selftest_fail),
      .weight       (weight),
      .limit        (limit),
      .fault_level  (fault_level),
      .force_safe   (force_safe),
      .fault        (fault),
      .fault_cause  (fault_cause),
      .disc_count   (disc_count),
      .m_rec_valid  (m_rec_valid),
      .m_rec_ready  (m_rec_ready),
      .m_rec_data   (m_rec_data)
  );

  // Model state after the last edge.
  int m_count;
  bit m_fault;
  logic [1:0] m_cause;
  bit m_mis_valid, m_flt_valid, m_lost;
  logic [31:0] m_mis_data, m_flt_data;
  bit reset_seen = 1'b0;
  int cycles = 0;
  int n_latch_limit = 0, n_latch_selftest = 0, n_latch_both = 0, n_latch_on_decrement = 0;
  int n_mismatch_rec = 0, n_drop = 0, n_lost_rec = 0, n_saturated = 0, n_taken = 0;
  int n_force_checks = 0, n_fault_miss = 0, n_latch_checks = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL N_PINS=%0d cycle=%0d %s", N_PINS, cycles, msg);
  endtask

  function automatic logic [31:0] make_rec(input logic [3:0] rtype, input bit lost,
                                           input logic [6:0] tag, input logic [19:0] value);
    return {rtype, lost, tag, value};
  endfunction

  // The compare counts as disagreeing: the registered any-disagreement or a
  // flag outside the self-test's check mask.
  function automatic bit disc_seen();
    return mismatch_any || (((diff_o | diff_oe) & ~check_mask) != '0);
  endfunction

  // The latch decision for the present inputs (before the edge).
  function automatic int count_next();
    if (disc_seen()) return (m_count + weight > COUNT_MAX) ? COUNT_MAX : m_count + weight;
    return (m_count == 0) ? 0 : m_count - 1;
  endfunction

  function automatic bit latch_now();
    return !m_fault && (count_next() >= limit || selftest_fail);
  endfunction

  task automatic model_edge();
    int c_new, pin;
    bit limit_hit, latch, mis_make, take, pending, more;
    logic [N_PINS-1:0] flagged;
    logic [19:0] value;
    if (rst_sys) begin
      m_count = 0;
      m_fault = 1'b0;
      m_cause = '0;
      m_mis_valid = 1'b0;
      m_flt_valid = 1'b0;
      m_lost = 1'b0;
      reset_seen = 1'b1;
      return;
    end
    c_new = count_next();
    limit_hit = c_new >= limit;
    latch = latch_now();
    if (latch) begin
      if (limit_hit && selftest_fail) n_latch_both++;
      else if (limit_hit) n_latch_limit++;
      else n_latch_selftest++;
      if (limit_hit && !disc_seen()) n_latch_on_decrement++;
    end
    if (c_new == COUNT_MAX && m_count == COUNT_MAX && disc_seen()) n_saturated++;
    mis_make = disc_seen() && m_count == 0 && !m_fault;
    // The record path: the offered slot is free again at the edge that
    // hands it over.
    take = (m_mis_valid || m_flt_valid) && m_rec_ready;
    if (take) begin
      n_taken++;
      if (m_mis_valid) m_mis_valid = 1'b0;
      else m_flt_valid = 1'b0;
    end
    pending = m_lost;
    if (mis_make) begin
      flagged = (diff_o | diff_oe) & ~check_mask;
      pin = -1;
      for (int p = N_PINS - 1; p >= 0; p--) if (flagged[p]) pin = p;
      more = 1'b0;
      for (int p = 0; p < N_PINS; p++) if (flagged[p] && p != pin) more = 1'b1;
      value = '0;
      if (pin < 0) begin
        // Only mismatch_any: pin 0 with both flags 0.
        pin = 0;
        value[MISMATCH_A_O_BIT] = stage_b_o[0];
        value[MISMATCH_A_OE_BIT] = stage_b_oe[0];
      end else begin
        value[MISMATCH_O_DIFF_BIT] = diff_o[pin];
        value[MISMATCH_OE_DIFF_BIT] = diff_oe[pin];
        value[MISMATCH_A_O_BIT] = stage_b_o[pin] ^ diff_o[pin];
        value[MISMATCH_A_OE_BIT] = stage_b_oe[pin] ^ diff_oe[pin];
      end
      value[MISMATCH_B_O_BIT] = stage_b_o[pin];
      value[MISMATCH_B_OE_BIT] = stage_b_oe[pin];
      value[MISMATCH_MORE_BIT] = more;
      value[RECORD_PIN_MSB:RECORD_PIN_LSB] = 8'(pin);
      if (!m_mis_valid) begin
        m_mis_valid = 1'b1;
        m_mis_data  = make_rec(EVT_MISMATCH, pending, 7'(pin), value);
        if (pending) n_lost_rec++;
        pending = 1'b0;
        n_mismatch_rec++;
      end else begin
        pending = 1'b1;
        n_drop++;
      end
    end
    if (latch) begin
      m_cause = {selftest_fail, limit_hit};
      if (m_flt_valid) fail("model: FAULT slot full at a latch");
      m_flt_valid = 1'b1;
      m_flt_data  = make_rec(EVT_FAULT, pending, {5'd0, m_cause}, {4'd0, 16'(c_new)});
      if (pending) n_lost_rec++;
      pending = 1'b0;
      m_fault = 1'b1;
    end
    m_lost  = pending;
    m_count = c_new;
  endtask

  task automatic check_after();
    logic [31:0] exp;
    if (!reset_seen) return;
    n_latch_checks++;
    if (fault !== m_fault) n_fault_miss++;
    if (fault !== m_fault) fail($sformatf("fault=%b, model %b", fault, m_fault));
    if (fault_cause !== (m_fault ? m_cause : 2'b00))
      fail($sformatf("fault_cause=%b, model %b", fault_cause, m_fault ? m_cause : 2'b00));
    if (disc_count !== 16'(m_count)) fail($sformatf("count=%0d, model %0d", disc_count, m_count));
    if (m_rec_valid !== (m_mis_valid || m_flt_valid))
      fail($sformatf("m_rec_valid=%b, model %b", m_rec_valid, m_mis_valid || m_flt_valid));
    exp = m_mis_valid ? m_mis_data : m_flt_data;
    if (m_rec_valid && (m_mis_valid || m_flt_valid) && m_rec_data !== exp)
      fail($sformatf("record %h, model %h", m_rec_data, exp));
  endtask

  task automatic tick();
    #(SETTLE);
    if (reset_seen && !rst_sys) begin
      n_force_checks++;
      if (force_safe !== (m_fault || latch_now()))
        fail($sformatf("force_safe=%b, model %b", force_safe, m_fault || latch_now()));
    end
    model_edge();
    clk_sys = 1'b1;
    #1;
    check_after();
    #(CLK_HALF - 1);
    clk_sys = 1'b0;
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycles);
    #(CLK_HALF - SETTLE);
  endtask

  function automatic logic [N_PINS-1:0] rand_pins(input int pct);
    logic [N_PINS-1:0] v;
    for (int p = 0; p < N_PINS; p++) v[p] = $urandom_range(99) < pct;
    return v;
  endfunction

  // Stage-1 inputs as the comparator makes them: flags, B's values, the
  // check mask of a self-test and mismatch_any from the flags it leaves in.
  task automatic drive(input int mis_pct, input int check_pct, input int stfail_pct);
    logic [N_PINS-1:0] m;
    int k;
    stage_b_o  = rand_pins(50);
    stage_b_oe = rand_pins(50);
    check_mask = '0;
    if ($urandom_range(99) < check_pct) begin
      k = $urandom_range(N_PINS - 1);
      check_mask[k] = 1'b1;
    end
    if ($urandom_range(99) < mis_pct) begin
      m = rand_pins($urandom_range(3) == 0 ? 40 : 5);
      if (m == '0) m[$urandom_range(N_PINS-1)] = 1'b1;
      diff_o  = m & rand_pins(70);
      diff_oe = m & ~diff_o | (m & rand_pins(30));
    end else begin
      diff_o  = '0;
      diff_oe = '0;
    end
    diff_o = diff_o | (check_mask & rand_pins(90));
    diff_oe = diff_oe | (check_mask & rand_pins(90));
    mismatch_any = |((diff_o | diff_oe) & ~check_mask);
    selftest_fail = (check_mask != '0) && ($urandom_range(99) < stfail_pct);
    fault_level = limit - 16'(weight);
  endtask

  task automatic new_limits(input int kind);
    case (kind)
      0: begin
        weight = 8'($urandom_range(8, 1));
        limit  = 16'($urandom_range(64, weight));
      end
      1: begin
        weight = 8'($urandom_range(255, 1));
        limit  = 16'($urandom_range(65535, weight));
      end
      2: begin
        weight = 8'd255;
        limit  = 16'd65535;
      end
      default: begin
        weight = 8'($urandom_range(4, 1));
        limit  = 16'(weight);
      end
    endcase
    fault_level = limit - 16'(weight);
  endtask

  initial begin
    int seg_mis, seg_ready, seg_check, seg_stfail;
    errors = 0;
    done = 1'b0;
    // Random initial state; rst_sys from the first edge, as the integration
    // requirements ask (the checker holds no promise before it).
    rst_sys = 1'b1;
    drive(50, 20, 20);
    tick();
    tick();
    rst_sys = 1'b0;
    // Directed: the defaults, a persisting disagreement latches at exactly
    // ceil(L / W) edges (checked by the model edge by edge).
    weight  = 8'd4;
    limit   = 16'd32;
    for (int c = 0; c < 12; c++) begin
      drive(100, 0, 0);
      m_rec_ready = 1'b1;
      tick();
    end
    // Lowering the limit below the present count latches on a decrement.
    rst_sys = 1'b1;
    tick();
    rst_sys = 1'b0;
    for (int c = 0; c < 5; c++) begin
      drive(100, 0, 0);
      tick();
    end
    limit = 16'd10;
    drive(0, 0, 0);
    tick();
    tick();
    // Drops: the sink stalls while first disagreements repeat from an empty
    // counter; the next record carries lost. Then a latch with a drop
    // pending: the FAULT record carries lost.
    for (int rep = 0; rep < 2; rep++) begin
      rst_sys = 1'b1;
      tick();
      rst_sys = 1'b0;
      weight = 8'd1;
      limit = 16'd100;
      m_rec_ready = 1'b0;
      for (int c = 0; c < 8; c++) begin
        drive(c % 2 == 0 ? 100 : 0, 0, 0);
        tick();
      end
      if (rep == 0) begin
        m_rec_ready = 1'b1;
        for (int c = 0; c < 3; c++) begin
          drive(0, 0, 0);
          tick();
        end
        m_rec_ready = 1'b0;
        drive(100, 0, 0);
        tick();
      end
      drive(0, 0, 0);
      tick();
      // A self-test failure latches: FAULT enters its own slot.
      drive(0, 100, 100);
      tick();
      m_rec_ready = 1'b1;
      for (int c = 0; c < 4; c++) begin
        drive(0, 0, 0);
        tick();
      end
    end
    // Both causes at one edge: the count reaches the limit while a check
    // fails.
    rst_sys = 1'b1;
    tick();
    rst_sys = 1'b0;
    weight  = 8'd4;
    limit   = 16'd8;
    drive(100, 0, 0);
    tick();
    do drive(100, 100, 100); while (!mismatch_any);
    tick();
    drive(0, 0, 0);
    tick();
    // Random segments.
    for (int c = 0; c < RUN_CYCLES; c++) begin
      if (c % SEGMENT_CYCLES == 0) begin
        seg_mis = $urandom_range(100);
        seg_ready = $urandom_range(100);
        seg_check = $urandom_range(3) == 0 ? 20 : 0;
        seg_stfail = $urandom_range(50);
        new_limits($urandom_range(3));
      end
      if ($urandom_range(999) < 3) new_limits($urandom_range(3));
      drive(seg_mis, seg_check, seg_stfail);
      m_rec_ready = $urandom_range(99) < seg_ready;
      rst_sys = $urandom_range(999) < 4;
      tick();
    end
    $display("INFO N_PINS=%0d latches limit=%0d selftest=%0d both=%0d on_decrement=%0d", N_PINS,
             n_latch_limit, n_latch_selftest, n_latch_both, n_latch_on_decrement);
    $display("INFO N_PINS=%0d mismatch_records=%0d dropped=%0d lost_records=%0d saturated=%0d",
             N_PINS, n_mismatch_rec, n_drop, n_lost_rec, n_saturated);
    if (n_latch_limit == 0 || n_latch_selftest == 0 || n_latch_both == 0 ||
        n_latch_on_decrement == 0 || n_drop == 0 || n_lost_rec == 0 || n_saturated == 0)
      fail("a latch cause, a drop, a lost record or saturation was not exercised");
    $display("FIGURE bucket_n%0d_fault_vs_model_edge_mismatches value=%0d/%0d latches=%0d target=0",
             N_PINS, n_fault_miss, n_latch_checks, n_latch_limit + n_latch_selftest + n_latch_both);
    done = 1'b1;
  end

endmodule

module tb_xchk_bucket;

  bit done16, done20;
  int errors16, errors20;
  int seed = 0;

  xchk_bucket_bench #(
      .N_PINS(16)
  ) u_bench16 (
      .done  (done16),
      .errors(errors16)
  );
  xchk_bucket_bench #(
      .N_PINS(20)
  ) u_bench20 (
      .done  (done20),
      .errors(errors20)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_bucket seed=%0d", seed);
    wait (done16 && done20);
    if (errors16 == 0 && errors20 == 0) $display("PASS tb_xchk_bucket seed=%0d", seed);
    else $fatal(1, "FAIL tb_xchk_bucket seed=%0d: %0d + %0d errors", seed, errors16, errors20);
    $finish;
  end

endmodule
