// Stuck comparator faults in vox_xchk, forced from the testbench onto the
// block (never a switch in the design): a stuck-at-0 on a pin's comparator
// XOR or on its flag fails that pin's self-test, commanded and by the sweep;
// a stuck-at-1 on another pin's XOR or flag is counted at every compare and
// latches the fault, as the specification's "What the counter catches" says;
// with either path into the counter (mismatch_any, the flags' reduction)
// stuck at 0 a real disagreement still latches. Expected edges and records
// come from the specification's formulas.

module xchk_stuck_bench #(
    parameter int N_PINS = 16,
    parameter int PERIOD = 0,
    parameter int WEIGHT = 4,
    parameter int LIMIT  = 32
) (
    output bit done,
    output int errors
);

  `include "vox_xchk_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int MAX_FAIL_LINES = 30;
  localparam int WATCHDOG_CYCLES = 200000;
  // XOR outputs or flag flops, o or oe, stuck at 0 or 1.
  localparam int SITE_XOR = 0;
  localparam int SITE_FLAG = 1;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic [N_PINS-1:0] a_o = '0, a_oe = '0;
  // Channel B inverted on these pins: a real disagreement.
  logic [N_PINS-1:0] split_o = '0;
  wire  [N_PINS-1:0] b_o = a_o ^ split_o;
  wire  [N_PINS-1:0] b_oe = a_oe;
  wire [N_PINS-1:0] out_o, out_oe;
  wire fault;
  logic s_cfg_valid = 1'b0;
  logic [31:0] s_cfg_data = '0;
  wire s_cfg_ready;
  wire m_evt_valid;
  wire [31:0] m_evt_data;

  // SKEW 0: the channels agree at every compare unless a fault is forced.
  vox_xchk #(
      .N_PINS               (N_PINS),
      .SKEW                 (0),
      .RESET_MISMATCH_WEIGHT(WEIGHT),
      .RESET_FAULT_LIMIT    (LIMIT),
      .RESET_SELFTEST_PERIOD(PERIOD)
  ) u_dut (
      .clk_sys    (clk_sys),
      .rst_sys    (rst_sys),
      .a_o        (a_o),
      .a_oe       (a_oe),
      .b_o        (b_o),
      .b_oe       (b_oe),
      .out_o      (out_o),
      .out_oe     (out_oe),
      .fault      (fault),
      .s_cfg_valid(s_cfg_valid),
      .s_cfg_ready(s_cfg_ready),
      .s_cfg_data (s_cfg_data),
      .m_evt_valid(m_evt_valid),
      .m_evt_ready(1'b1),
      .m_evt_data (m_evt_data)
  );

  int cycles = 0;
  int fault_rise_edge = -1;
  logic [31:0] records[$];
  int record_edge[$];
  bit prev_fault = 1'b0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES)
      $display("FAIL N_PINS=%0d PERIOD=%0d cycle=%0d %s", N_PINS, PERIOD, cycles, msg);
  endtask

  // Edge bookkeeping: edge n is the rising edge after cycles == n; records
  // and the fault as they are after it.
  always @(posedge clk_sys) begin
    #1;
    if (m_evt_valid && !rst_sys) begin
      records.push_back(m_evt_data);
      record_edge.push_back(cycles);
    end
    if (fault && !prev_fault) fault_rise_edge = cycles;
    prev_fault = fault;
  end

  task automatic tick();
    #(CLK_HALF);
    clk_sys = 1'b1;
    #(CLK_HALF);
    clk_sys = 1'b0;
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycles);
    // The channels change at random, both alike.
    a_o  = a_o ^ N_PINS'($urandom);
    a_oe = a_oe ^ N_PINS'($urandom);
  endtask

  task automatic run(input int n);
    for (int i = 0; i < n; i++) tick();
  endtask

  task automatic do_reset();
    rst_sys = 1'b1;
    run(2);
    rst_sys = 1'b0;
    fault_rise_edge = -1;
    prev_fault = 1'b0;
    run(2);
    records.delete();
    record_edge.delete();
  endtask

  // One SELFTEST word; returns its handshake edge.
  task automatic selftest(input int k, output int hs_edge);
    s_cfg_valid = 1'b1;
    s_cfg_data  = {CFG_SELFTEST, 16'd0, 8'(k)};
    while (1) begin
      #(CLK_HALF - 1);
      if (s_cfg_ready) begin
        hs_edge = cycles;
        #1;
        clk_sys = 1'b1;
        #(CLK_HALF);
        clk_sys = 1'b0;
        cycles++;
        s_cfg_valid = 1'b0;
        break;
      end
      #1;
      clk_sys = 1'b1;
      #(CLK_HALF);
      clk_sys = 1'b0;
      cycles++;
    end
  endtask

  // Force one site of pin p stuck at value; sel_oe picks the enable's XOR
  // or flag. The hierarchy names are the design's unit interfaces.
  task automatic force_site(input int site, input int p, input bit sel_oe, input bit value);
    case (site)
      SITE_XOR: if (!sel_oe) force_xor_o(p, value);
 else force_xor_oe(p, value);
      default:  if (!sel_oe) force_flag_o(p, value);
 else force_flag_oe(p, value);
    endcase
  endtask

  logic [N_PINS-1:0] xor_o_mask = '0, xor_oe_mask = '0, flag_o_mask = '0, flag_oe_mask = '0;
  logic [N_PINS-1:0] xor_o_val = '0, xor_oe_val = '0, flag_o_val = '0, flag_oe_val = '0;

  task automatic force_xor_o(input int p, input bit value);
    xor_o_mask[p] = 1'b1;
    xor_o_val[p]  = value;
  endtask
  task automatic force_xor_oe(input int p, input bit value);
    xor_oe_mask[p] = 1'b1;
    xor_oe_val[p]  = value;
  endtask
  task automatic force_flag_o(input int p, input bit value);
    flag_o_mask[p] = 1'b1;
    flag_o_val[p]  = value;
  endtask
  task automatic force_flag_oe(input int p, input bit value);
    flag_oe_mask[p] = 1'b1;
    flag_oe_val[p]  = value;
  endtask

  // The XORs are the outputs of each pin's vox_xchk_pin_compare; the flags
  // the stage-1 flag outputs of the comparator. Each forced net is the
  // design's value with the stuck bits replaced.
  genvar gp;
  generate
    for (gp = 0; gp < N_PINS; gp = gp + 1) begin : g_force
      always @(xor_o_mask[gp] or xor_o_val[gp]) begin
        if (xor_o_mask[gp]) force u_dut.u_compare.g_pin[gp].u_pin_compare.raw_o = xor_o_val[gp];
        else release u_dut.u_compare.g_pin[gp].u_pin_compare.raw_o;
      end
      always @(xor_oe_mask[gp] or xor_oe_val[gp]) begin
        if (xor_oe_mask[gp]) force u_dut.u_compare.g_pin[gp].u_pin_compare.raw_oe = xor_oe_val[gp];
        else release u_dut.u_compare.g_pin[gp].u_pin_compare.raw_oe;
      end
    end
  endgenerate

  always @(flag_o_mask or flag_o_val) begin
    if (flag_o_mask != '0)
      force u_dut.diff_o = (u_dut.u_compare.diff_o_reg & ~flag_o_mask) | (flag_o_val & flag_o_mask);
    else release u_dut.diff_o;
  end
  always @(flag_oe_mask or flag_oe_val) begin
    if (flag_oe_mask != '0)
      force u_dut.diff_oe = (u_dut.u_compare.diff_oe_reg & ~flag_oe_mask) |
        (flag_oe_val & flag_oe_mask);
    else release u_dut.diff_oe;
  end

  task automatic release_all();
    xor_o_mask   = '0;
    xor_oe_mask  = '0;
    flag_o_mask  = '0;
    flag_oe_mask = '0;
    #0;
  endtask

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  // Index of the first record of a type on pin p (value [15:8]), or -1.
  function automatic int find_record(input logic [3:0] rtype, input int p);
    foreach (records[i])
    if (records[i][31:28] == rtype && (p < 0 || int'(records[i][15:8]) == p)) return i;
    return -1;
  endfunction

  int n_sa0_cmd = 0, n_sa0_cmd_caught = 0, n_sa0_sweep = 0, n_sa0_sweep_caught = 0;
  int n_sa1 = 0, n_sa1_caught = 0, n_sa1_exact = 0, n_other_pass = 0, n_other_trials = 0;
  int sweep_latency_max = 0;
  int n_path = 0, n_path_caught = 0;

  initial begin
    int k, j, hs, idx, site, start_edge, expect_edge;
    bit sel_oe;
    errors = 0;
    done   = 1'b0;
    do_reset();
    // Stuck-at-0: every site kind on a random pin, the pin's own self-test.
    for (int t = 0; t < 8; t++) begin
      site   = t / 4;
      sel_oe = t % 2;
      k      = $urandom_range(N_PINS - 1);
      do_reset();
      force_site(site, k, sel_oe, 1'b0);
      run(3);
      if (PERIOD == 0) begin
        // Commanded: SELFTEST_FAIL at s + 2 = h + 3, seen flag of the stuck
        // path 0, fault latched at that edge with cause self-test.
        n_sa0_cmd++;
        selftest(k, hs);
        run(8);
        idx = find_record(EVT_SELFTEST_FAIL, k);
        if (idx >= 0 && records[idx][sel_oe ? SELFTEST_SEEN_OE_BIT : SELFTEST_SEEN_O_BIT] == 1'b0
            && records[idx][sel_oe ? SELFTEST_SEEN_O_BIT : SELFTEST_SEEN_OE_BIT] == 1'b1 &&
            !records[idx][SELFTEST_SWEEP_BIT] && fault && fault_rise_edge == hs + 3 &&
            find_record(
                EVT_FAULT, -1
            ) >= 0 && records[find_record(
                EVT_FAULT, -1
            )][EVT_TAG_LSB+FAULT_CAUSE_SELFTEST_BIT])
          n_sa0_cmd_caught++;
        else
          fail($sformatf(
               "stuck-at-0 %s %s pin %0d: SELFTEST_FAIL index %0d, fault %b at %0d (handshake %0d)",
               site == SITE_XOR ? "XOR" : "flag",
               sel_oe ? "oe" : "o",
               k,
               idx,
               fault,
               fault_rise_edge,
               hs
               ));
      end else begin
        // Sweep: within N_PINS x P edges (no commands), SELFTEST_FAIL with
        // bit 3 and the fault; the SWEEP record of that sweep has tag bit 0.
        n_sa0_sweep++;
        start_edge = cycles;
        run(N_PINS * PERIOD + 2 * N_PINS * PERIOD + 10);
        idx = find_record(EVT_SELFTEST_FAIL, k);
        if (idx >= 0 && records[idx][SELFTEST_SWEEP_BIT] && fault &&
            fault_rise_edge - start_edge <= N_PINS * PERIOD + 2 &&
            find_record(
                EVT_SWEEP, -1
            ) >= 0 && records[find_record(
                EVT_SWEEP, -1
            )][EVT_TAG_LSB]) begin
          n_sa0_sweep_caught++;
          if (fault_rise_edge - start_edge > sweep_latency_max)
            sweep_latency_max = fault_rise_edge - start_edge;
        end else
          fail($sformatf(
               "sweep, stuck-at-0 %s %s pin %0d: SELFTEST_FAIL index %0d, fault %b at %0d from %0d",
               site == SITE_XOR ? "XOR" : "flag",
               sel_oe ? "oe" : "o",
               k,
               idx,
               fault,
               fault_rise_edge,
               start_edge
               ));
      end
      release_all();
    end
    // Stuck-at-0 on one path into disc_seen: a real, persistent
    // disagreement on pin j from compare n still latches at n + ceil(L / W).
    for (int t = 0; t < 4; t++) begin
      j = $urandom_range(N_PINS - 1);
      do_reset();
      n_path++;
      if (t % 2 == 0) force u_dut.mismatch_any = 1'b0;
      else force u_dut.u_bucket.pin_flagged = 1'b0;
      start_edge = cycles;
      split_o[j] = 1'b1;
      run(ceil_div(LIMIT, WEIGHT) + 12);
      if (fault && (fault_rise_edge == start_edge + ceil_div(
              LIMIT, WEIGHT
          ) || (PERIOD != 0 && fault_rise_edge > start_edge + ceil_div(
              LIMIT, WEIGHT
          ) && fault_rise_edge <= start_edge + ceil_div(
              LIMIT, WEIGHT
          ) + 3)))
        n_path_caught++;
      else
        fail($sformatf(
             "%s stuck at 0, pin %0d disagreeing from %0d: fault %b at %0d",
             t % 2 == 0 ? "mismatch_any" : "the flag reduction",
             j,
             start_edge,
             fault,
             fault_rise_edge
             ));
      split_o = '0;
      release u_dut.mismatch_any;
      release u_dut.u_bucket.pin_flagged;
    end
    // Stuck-at-1 on pin j: counted at every compare but j's injected ones;
    // the fault latches ceil(L / W) edges after the first stuck compare (no
    // injection of pin j in between: commands go to another pin, the sweep
    // is checked for it), pin j is safe from the first compare for a stuck
    // XOR, and a self-test of another pin still passes (bit 2 set).
    for (int t = 0; t < 8; t++) begin
      site   = t / 4;
      sel_oe = t % 2;
      j      = $urandom_range(N_PINS - 1);
      k      = (j + 1 + $urandom_range(N_PINS - 2)) % N_PINS;
      do_reset();
      n_sa1++;
      // Forced before edge n = cycles: a stuck XOR disagrees from the compare
      // at n, so the fault latches at n + ceil(L / W); a stuck flag (after
      // the flop) is counted from edge n itself, one edge earlier.
      start_edge = cycles;
      force_site(site, j, sel_oe, 1'b1);
      expect_edge = (site == SITE_XOR) ? start_edge + ceil_div(LIMIT, WEIGHT) :
          start_edge + ceil_div(LIMIT, WEIGHT) - 1;
      if (PERIOD == 0 && ceil_div(LIMIT, WEIGHT) > 6) begin
        // A SELFTEST of another pin while the counter climbs.
        n_other_trials++;
        selftest(k, hs);
      end
      run(ceil_div(LIMIT, WEIGHT) + 12);
      if (site == SITE_XOR && (out_o[j] !== 1'b0 || out_oe[j] !== 1'b0))
        fail($sformatf("pin %0d not safe with its XOR stuck at 1", j));
      if (fault) n_sa1_caught++;
      else fail($sformatf("stuck-at-1 on pin %0d not latched", j));
      if (fault_rise_edge == expect_edge ||
          (PERIOD != 0 && fault_rise_edge > expect_edge &&
           fault_rise_edge <= expect_edge + ceil_div(
              ceil_div(LIMIT, WEIGHT), 7
          ) + 1))
        n_sa1_exact++;
      else
        fail($sformatf(
             "stuck-at-1 %s %s pin %0d: fault at edge %0d, expected %0d",
             site == SITE_XOR ? "XOR" : "flag",
             sel_oe ? "oe" : "o",
             j,
             fault_rise_edge,
             expect_edge
             ));
      if (find_record(
              EVT_FAULT, -1
          ) < 0 || !records[find_record(
              EVT_FAULT, -1
          )][EVT_TAG_LSB+FAULT_CAUSE_LIMIT_BIT])
        fail("no FAULT record with cause limit for a stuck-at-1");
      if (PERIOD == 0 && ceil_div(LIMIT, WEIGHT) > 6) begin
        idx = find_record(EVT_SELFTEST_PASS, k);
        if (idx >= 0 && records[idx][SELFTEST_SEEN_OTHER_BIT]) n_other_pass++;
        else
          fail($sformatf("self-test of pin %0d beside a stuck-at-1 on pin %0d did not pass", k, j));
      end
      release_all();
    end
    if (PERIOD == 0) begin
      $display("FIGURE stuck_n%0d_sa0_fails_own_selftest value=%0d/%0d target=all", N_PINS,
               n_sa0_cmd_caught, n_sa0_cmd);
      $display("FIGURE stuck_n%0d_other_pin_selftest_passes_beside_sa1 value=%0d/%0d target=all",
               N_PINS, n_other_pass, n_other_trials);
    end else
      $display(
          "FIGURE stuck_n%0d_p%0d_sa0_fails_sweep value=%0d/%0d (latency <= %0d edges) target=all within %0d",
          N_PINS,
          PERIOD,
          n_sa0_sweep_caught,
          n_sa0_sweep,
          sweep_latency_max,
          N_PINS * PERIOD + 2
      );
    $display("FIGURE stuck_n%0d_p%0d_one_counter_path_sa0_still_latches value=%0d/%0d target=all",
             N_PINS, PERIOD, n_path_caught, n_path);
    $display(
        "FIGURE stuck_n%0d_p%0d_sa1_latched_by_counter value=%0d/%0d (%0d at the expected edge) target=all",
        N_PINS, PERIOD, n_sa1_caught, n_sa1, n_sa1_exact);
    done = 1'b1;
  end

endmodule

module tb_xchk_stuck;

  bit done_cmd, done_sweep;
  int errors_cmd, errors_sweep;
  int seed = 0;

  xchk_stuck_bench #(
      .N_PINS(16),
      .PERIOD(0)
  ) u_bench_cmd (
      .done  (done_cmd),
      .errors(errors_cmd)
  );
  xchk_stuck_bench #(
      .N_PINS(20),
      .PERIOD(14),
      .WEIGHT(3),
      .LIMIT (40)
  ) u_bench_sweep (
      .done  (done_sweep),
      .errors(errors_sweep)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_stuck seed=%0d", seed);
    wait (done_cmd && done_sweep);
    if (errors_cmd == 0 && errors_sweep == 0) $display("PASS tb_xchk_stuck seed=%0d", seed);
    else $fatal(1, "FAIL tb_xchk_stuck seed=%0d: %0d + %0d errors", seed, errors_cmd, errors_sweep);
    $finish;
  end

endmodule
