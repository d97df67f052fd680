// Unit test of vox_xchk_compare against the specification's compare and
// output stage: the output precedence table, the stage-1 flops and the
// injected pin's view, for 16 pins (reset safe all zeros) and 20 pins
// (nonzero reset safe values), random and directed, rst_sys in operation.

module xchk_compare_bench #(
    parameter int N_PINS = 16,
    parameter logic [N_PINS-1:0] RESET_SAFE_O = '0,
    parameter logic [N_PINS-1:0] RESET_SAFE_OE = '0,
    parameter int RUN_CYCLES = 30000
) (
    output bit done,
    output int errors
);

  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_FAIL_LINES = 30;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic [N_PINS-1:0] a_dly_o = '0;
  logic [N_PINS-1:0] a_dly_oe = '0;
  logic a_valid = 1'b0;
  logic [N_PINS-1:0] b_o = '0;
  logic [N_PINS-1:0] b_oe = '0;
  logic [N_PINS-1:0] inject_mask = '0;
  logic [N_PINS-1:0] safe_o = '0;
  logic [N_PINS-1:0] safe_oe = '0;
  logic force_safe = 1'b0;
  wire [N_PINS-1:0] out_o;
  wire [N_PINS-1:0] out_oe;
  wire mismatch_any;
  wire [N_PINS-1:0] diff_o;
  wire [N_PINS-1:0] diff_oe;
  wire [N_PINS-1:0] stage_b_o;
  wire [N_PINS-1:0] stage_b_oe;

  vox_xchk_compare #(
      .N_PINS       (N_PINS),
      .RESET_SAFE_O (RESET_SAFE_O),
      .RESET_SAFE_OE(RESET_SAFE_OE)
  ) u_dut (
      .clk_sys     (clk_sys),
      .rst_sys     (rst_sys),
      .a_dly_o     (a_dly_o),
      .a_dly_oe    (a_dly_oe),
      .a_valid     (a_valid),
      .b_o         (b_o),
      .b_oe        (b_oe),
      .inject_mask (inject_mask),
      .safe_o      (safe_o),
      .safe_oe     (safe_oe),
      .force_safe  (force_safe),
      .out_o       (out_o),
      .out_oe      (out_oe),
      .mismatch_any(mismatch_any),
      .diff_o      (diff_o),
      .diff_oe     (diff_oe),
      .stage_b_o   (stage_b_o),
      .stage_b_oe  (stage_b_oe)
  );

  // Model state: the flops after the last edge.
  logic [N_PINS-1:0] m_out_o, m_out_oe, m_diff_o, m_diff_oe, m_sb_o, m_sb_oe;
  logic m_mis;
  bit   reset_seen = 1'b0;
  int   cycles = 0;
  // Counts of each precedence row exercised (pin-edges).
  int n_rst = 0, n_fault = 0, n_hold = 0, n_invalid = 0, n_disagree = 0, n_agree = 0;
  int n_hold_while_fault = 0, n_inject_invalid = 0, n_safe_misses = 0, n_disagree_pins = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL N_PINS=%0d cycle=%0d %s", N_PINS, cycles, msg);
  endtask

  // The specification's table, applied at one edge to the inputs it samples.
  task automatic model_edge();
    logic [N_PINS-1:0] view_o, view_oe, d_o, d_oe;
    view_o  = (a_dly_o & ~inject_mask) | (~b_o & inject_mask);
    view_oe = (a_dly_oe & ~inject_mask) | (~b_oe & inject_mask);
    d_o     = view_o ^ b_o;
    d_oe    = view_oe ^ b_oe;
    if (rst_sys) begin
      m_out_o = RESET_SAFE_O;
      m_out_oe = RESET_SAFE_OE;
      m_mis = 1'b0;
      m_diff_o = '0;
      m_diff_oe = '0;
      m_sb_o = '0;
      m_sb_oe = '0;
      reset_seen = 1'b1;
      n_rst++;
      return;
    end
    for (int p = 0; p < N_PINS; p++) begin
      if (force_safe) begin
        m_out_o[p]  = safe_o[p];
        m_out_oe[p] = safe_oe[p];
        n_fault++;
        if (inject_mask[p]) n_hold_while_fault++;
      end else if (inject_mask[p]) begin
        n_hold++;
        if (!a_valid) n_inject_invalid++;
      end else if (!a_valid || d_o[p] || d_oe[p]) begin
        m_out_o[p]  = safe_o[p];
        m_out_oe[p] = safe_oe[p];
        if (!a_valid) n_invalid++;
        else n_disagree++;
      end else begin
        m_out_o[p]  = b_o[p];
        m_out_oe[p] = b_oe[p];
        n_agree++;
      end
    end
    m_mis = a_valid && (|((d_o | d_oe) & ~inject_mask));
    m_diff_o = d_o & (a_valid ? {N_PINS{1'b1}} : inject_mask);
    m_diff_oe = d_oe & (a_valid ? {N_PINS{1'b1}} : inject_mask);
    m_sb_o = b_o;
    m_sb_oe = b_oe;
  endtask

  task automatic check_outputs();
    if (!reset_seen) return;
    if (out_o !== m_out_o || out_oe !== m_out_oe)
      fail($sformatf("out o=%h oe=%h, model o=%h oe=%h", out_o, out_oe, m_out_o, m_out_oe));
    if (mismatch_any !== m_mis) fail($sformatf("mismatch_any=%b, model %b", mismatch_any, m_mis));
    if (diff_o !== m_diff_o || diff_oe !== m_diff_oe)
      fail($sformatf("diff o=%h oe=%h, model o=%h oe=%h", diff_o, diff_oe, m_diff_o, m_diff_oe));
    if (stage_b_o !== m_sb_o || stage_b_oe !== m_sb_oe) fail("stage_b differs from B");
  endtask

  // Safe on the next cycle: every disagreeing, not injected pin of a valid
  // compare without force_safe shows the safe set after the edge.
  logic [N_PINS-1:0] dis_pins;
  task automatic tick();
    logic [N_PINS-1:0] v_o, v_oe;
    v_o = (a_dly_o & ~inject_mask) | (~b_o & inject_mask);
    v_oe = (a_dly_oe & ~inject_mask) | (~b_oe & inject_mask);
    dis_pins = (rst_sys || !a_valid) ? '0 : ((v_o ^ b_o) | (v_oe ^ b_oe)) & ~inject_mask;
    #(SETTLE);
    model_edge();
    clk_sys = 1'b1;
    #1;
    check_outputs();
    if (reset_seen)
      for (int p = 0; p < N_PINS; p++)
        if (dis_pins[p]) begin
          n_disagree_pins++;
          if (out_o[p] !== safe_o[p] || out_oe[p] !== safe_oe[p]) n_safe_misses++;
        end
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

  function automatic logic [N_PINS-1:0] onehot(input int k);
    logic [N_PINS-1:0] v = '0;
    v[k] = 1'b1;
    return v;
  endfunction

  // Random inputs; flip_pct is the chance per pin that A's view differs.
  task automatic drive_random(input int flip_pct, input int invalid_pct, input int inject_pct,
                              input int force_pct);
    b_o = rand_pins(50);
    b_oe = rand_pins(50);
    a_dly_o = b_o ^ rand_pins(flip_pct);
    a_dly_oe = b_oe ^ rand_pins(flip_pct);
    a_valid = $urandom_range(99) >= invalid_pct;
    inject_mask = ($urandom_range(99) < inject_pct) ? onehot($urandom_range(N_PINS - 1)) : '0;
    force_safe = $urandom_range(99) < force_pct;
    if ($urandom_range(99) < 5) begin
      safe_o  = rand_pins(50);
      safe_oe = rand_pins(50);
    end
  endtask

  initial begin
    errors = 0;
    done   = 1'b0;
    // Random initial state for a few edges, then reset.
    for (int c = 0; c < 3; c++) begin
      drive_random(30, 30, 10, 10);
      rst_sys = 1'b0;
      tick();
    end
    rst_sys = 1'b1;
    drive_random(30, 30, 10, 10);
    tick();
    tick();
    rst_sys = 1'b0;
    // Directed: each row of the precedence table on pin 0 and the last pin.
    safe_o  = rand_pins(50);
    safe_oe = rand_pins(50);
    for (int row = 0; row < 16; row++) begin
      drive_random(0, 0, 0, 0);
      force_safe = row[0];
      a_valid = !row[1];
      inject_mask = row[2] ? onehot(N_PINS - 1) : '0;
      if (row[3]) begin
        a_dly_o[0] = ~b_o[0];
        a_dly_oe[N_PINS-1] = ~b_oe[N_PINS-1];
      end
      tick();
      // o alone differing, oe alone differing, on each pin in turn.
      drive_random(0, 0, 0, 0);
      a_dly_o[row%N_PINS] = ~b_o[row%N_PINS];
      tick();
      drive_random(0, 0, 0, 0);
      a_dly_oe[row%N_PINS] = ~b_oe[row%N_PINS];
      tick();
      tick();  // agreement again: no hysteresis
    end
    // Random segments of different character, with resets in operation.
    for (int c = 0; c < RUN_CYCLES; c++) begin
      case ((c / 500) % 4)
        0: drive_random(1, 2, 5, 2);
        1: drive_random(10, 10, 10, 5);
        2: drive_random(50, 20, 30, 20);
        default: drive_random(3, 0, 0, 0);
      endcase
      rst_sys = $urandom_range(999) < 3;
      tick();
    end
    if (n_rst < 10 || n_fault == 0 || n_hold == 0 || n_invalid == 0 || n_disagree == 0 ||
        n_agree == 0 || n_hold_while_fault == 0 || n_inject_invalid == 0)
      fail($sformatf(
           "precedence rows not all exercised: %0d %0d %0d %0d %0d %0d %0d %0d",
           n_rst,
           n_fault,
           n_hold,
           n_invalid,
           n_disagree,
           n_agree,
           n_hold_while_fault,
           n_inject_invalid
           ));
    $display("FIGURE compare_n%0d_disagreeing_pin_not_safe_next_cycle value=%0d/%0d target=0",
             N_PINS, n_safe_misses, n_disagree_pins);
    if (n_safe_misses != 0) fail("a disagreeing pin was not safe after its compare edge");
    $display(
        "INFO N_PINS=%0d rows: reset=%0d fault=%0d hold=%0d invalid=%0d disagree=%0d agree=%0d",
        N_PINS, n_rst, n_fault, n_hold, n_invalid, n_disagree, n_agree);
    done = 1'b1;
  end

endmodule

module tb_xchk_compare;

  localparam int N20 = 20;
  bit done16, done20;
  int errors16, errors20;
  int seed = 0;

  xchk_compare_bench #(
      .N_PINS(16)
  ) u_bench16 (
      .done  (done16),
      .errors(errors16)
  );
  xchk_compare_bench #(
      .N_PINS       (N20),
      .RESET_SAFE_O (20'hA_5C3E),
      .RESET_SAFE_OE(20'h5_F00F)
  ) u_bench20 (
      .done  (done20),
      .errors(errors20)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_compare seed=%0d", seed);
    wait (done16 && done20);
    if (errors16 == 0 && errors20 == 0) $display("PASS tb_xchk_compare seed=%0d", seed);
    else $fatal(1, "FAIL tb_xchk_compare seed=%0d: %0d + %0d errors", seed, errors16, errors20);
    $finish;
  end

endmodule
