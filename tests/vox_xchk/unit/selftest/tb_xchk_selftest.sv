// Unit test of vox_xchk_selftest against the specification's comparator
// self-test: a cycle model of the inject and check masks, the check, the
// self-test record slot and its lost flag, with back-to-back starts, passing
// and failing checks, a random record sink and rst_sys in operation, at 16,
// 20 and 256 pins (the full 8-bit pin index).

module xchk_selftest_bench #(
    parameter int N_PINS = 16,
    parameter int RUN_CYCLES = 30000
) (
    output bit done,
    output int errors
);

  `include "vox_xchk_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int SETTLE = 4;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int MAX_FAIL_LINES = 30;
  localparam int SEGMENT_CYCLES = 300;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic selftest_start = 1'b0;
  logic [7:0] selftest_pin = '0;
  logic [N_PINS-1:0] diff_o = '0;
  logic [N_PINS-1:0] diff_oe = '0;
  logic m_rec_ready = 1'b0;
  wire [N_PINS-1:0] inject_mask;
  wire [N_PINS-1:0] check_mask;
  wire selftest_fail;
  wire selftest_busy;
  wire m_rec_valid;
  wire [31:0] m_rec_data;

  vox_xchk_selftest #(
      .N_PINS(N_PINS)
  ) u_dut (
      .clk_sys       (clk_sys),
      .rst_sys       (rst_sys),
      .selftest_start(selftest_start),
      .selftest_pin  (selftest_pin),
      .diff_o        (diff_o),
      .diff_oe       (diff_oe),
      .inject_mask   (inject_mask),
      .check_mask    (check_mask),
      .selftest_fail (selftest_fail),
      .selftest_busy (selftest_busy),
      .m_rec_valid   (m_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_data    (m_rec_data)
  );

  logic [N_PINS-1:0] m_inject, m_check;
  bit m_slot_valid, m_lost;
  // Busy: from the edge that takes a start through the four edges after its
  // check edge (the flag is high in the cycles before the next six edges).
  localparam int BUSY_EDGES = 6;
  int m_busy_left;
  logic [31:0] m_slot;
  bit reset_seen = 1'b0;
  int cycles = 0;
  int n_pass = 0, n_fail = 0, n_drop = 0, n_lost = 0, n_b2b = 0, n_taken = 0;
  int n_fail_o = 0, n_fail_oe = 0, n_fail_other = 0;
  int last_start_edge = -100;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_FAIL_LINES) $display("FAIL N_PINS=%0d cycle=%0d %s", N_PINS, cycles, msg);
  endtask

  function automatic int mask_pin(input logic [N_PINS-1:0] m);
    for (int p = 0; p < N_PINS; p++) if (m[p]) return p;
    return -1;
  endfunction

  // The check of the present edge: pass needs both of pin k's flags and no
  // other pin's.
  function automatic bit check_pass();
    int k = mask_pin(m_check);
    logic [N_PINS-1:0] others = (diff_o | diff_oe) & ~m_check;
    return diff_o[k] && diff_oe[k] && others == '0;
  endfunction

  task automatic model_edge();
    int k;
    bit pass, pending;
    logic [19:0] value;
    if (rst_sys) begin
      m_inject = '0;
      m_check = '0;
      m_slot_valid = 1'b0;
      m_lost = 1'b0;
      m_busy_left = 0;
      reset_seen = 1'b1;
      return;
    end
    if (m_slot_valid && m_rec_ready) begin
      m_slot_valid = 1'b0;
      n_taken++;
    end
    pending = m_lost;
    if (m_check != '0) begin
      k = mask_pin(m_check);
      pass = check_pass();
      value = '0;
      value[SELFTEST_SEEN_O_BIT] = diff_o[k];
      value[SELFTEST_SEEN_OE_BIT] = diff_oe[k];
      value[SELFTEST_SEEN_OTHER_BIT] = ((diff_o | diff_oe) & ~m_check) != '0;
      value[RECORD_PIN_MSB:RECORD_PIN_LSB] = 8'(k);
      if (pass) n_pass++;
      else begin
        n_fail++;
        if (!diff_o[k]) n_fail_o++;
        if (!diff_oe[k]) n_fail_oe++;
        if (value[SELFTEST_SEEN_OTHER_BIT]) n_fail_other++;
      end
      if (!m_slot_valid) begin
        m_slot_valid = 1'b1;
        m_slot = {pass ? EVT_SELFTEST_PASS : EVT_SELFTEST_FAIL, pending, 7'(k), value};
        if (pending) n_lost++;
        pending = 1'b0;
      end else begin
        pending = 1'b1;
        n_drop++;
      end
    end
    m_lost   = pending;
    m_check  = m_inject;
    m_inject = '0;
    if (selftest_start) m_inject[selftest_pin] = 1'b1;
    if (m_busy_left > 0) m_busy_left--;
    if (selftest_start) m_busy_left = BUSY_EDGES;
  endtask

  task automatic tick();
    #(SETTLE);
    if (reset_seen && !rst_sys) begin
      if (selftest_fail !== (m_check != '0 && !check_pass()))
        fail($sformatf("selftest_fail=%b, model %b", selftest_fail, m_check != '0 && !check_pass()
             ));
    end
    if (selftest_start && !rst_sys && last_start_edge == cycles - BUSY_EDGES - 1) n_b2b++;
    if (selftest_start && !rst_sys) last_start_edge = cycles;
    model_edge();
    clk_sys = 1'b1;
    #1;
    if (reset_seen) begin
      if (inject_mask !== m_inject) fail($sformatf("inject %h, model %h", inject_mask, m_inject));
      if (check_mask !== m_check) fail($sformatf("check %h, model %h", check_mask, m_check));
      if (selftest_busy !== (m_busy_left > 0))
        fail($sformatf("selftest_busy=%b, model %b", selftest_busy, m_busy_left > 0));
      if (m_rec_valid !== m_slot_valid)
        fail($sformatf("m_rec_valid=%b, model %b", m_rec_valid, m_slot_valid));
      else if (m_rec_valid && m_rec_data !== m_slot)
        fail($sformatf("record %h, model %h", m_rec_data, m_slot));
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

  // The flags the comparator would show: at a check edge mostly exactly the
  // injected pin, sometimes a missing flag or another pin flagged.
  task automatic drive(input int start_pct, input int bad_pct);
    // The controller never starts while busy.
    selftest_start = ($urandom_range(99) < start_pct) && !(reset_seen && m_busy_left > 0);
    selftest_pin   = 8'($urandom_range(N_PINS - 1));
    if (!selftest_start && $urandom_range(1) == 0) selftest_pin = 8'($urandom);
    diff_o  = '0;
    diff_oe = '0;
    if ($urandom_range(99) < bad_pct) begin
      diff_o  = rand_pins(3);
      diff_oe = rand_pins(3);
    end
    if (m_check != '0) begin
      diff_o  = diff_o | m_check;
      diff_oe = diff_oe | m_check;
      if ($urandom_range(99) < bad_pct) begin
        case ($urandom_range(
            2
        ))
          0: diff_o = diff_o & ~m_check;
          1: diff_oe = diff_oe & ~m_check;
          default: ;
        endcase
      end
    end
  endtask

  initial begin
    int seg_start, seg_bad, seg_ready;
    errors = 0;
    done = 1'b0;
    rst_sys = 1'b1;
    drive(50, 50);
    tick();
    tick();
    rst_sys = 1'b0;  // Directed: every pin in turn, one start every BUSY_EDGES + 1 edges
    // (as soon as the busy flag allows), sink ready: all pass.
    m_rec_ready = 1'b1;
    for (int k = 0; k < N_PINS; k++) begin
      drive(0, 0);
      selftest_start = 1'b1;
      selftest_pin   = 8'(k);
      tick();
      for (int i = 0; i < BUSY_EDGES; i++) begin
        drive(0, 0);
        tick();
      end
    end
    if (n_pass != N_PINS || n_fail != 0)
      fail($sformatf("every-pin sweep: %0d pass, %0d fail of %0d", n_pass, n_fail, N_PINS));
    $display("FIGURE selftest_n%0d_every_pin_pass value=%0d target=%0d", N_PINS, n_pass,
             N_PINS);  // Starts as often as allowed with the sink stalled: drops and a lost
    // record.
    m_rec_ready = 1'b0;
    for (int c = 0; c < 4 * (BUSY_EDGES + 1); c++) begin
      drive(100, 0);
      tick();
    end
    m_rec_ready = 1'b1;
    for (int c = 0; c < 4; c++) begin
      drive(0, 0);
      tick();
    end
    for (int c = 0; c < RUN_CYCLES; c++) begin
      if (c % SEGMENT_CYCLES == 0) begin
        seg_start = $urandom_range(100);
        seg_bad   = $urandom_range(40);
        seg_ready = $urandom_range(100);
      end
      drive(seg_start, seg_bad);
      m_rec_ready = $urandom_range(99) < seg_ready;
      rst_sys = $urandom_range(999) < 4;
      tick();
    end
    $display(
        "INFO N_PINS=%0d pass=%0d fail=%0d (o %0d, oe %0d, other %0d) drop=%0d lost=%0d b2b=%0d",
        N_PINS, n_pass, n_fail, n_fail_o, n_fail_oe, n_fail_other, n_drop, n_lost, n_b2b);
    if (n_fail_o == 0 || n_fail_oe == 0 || n_fail_other == 0 || n_drop == 0 || n_lost == 0 ||
        n_b2b == 0)
      fail("a failure kind, a drop, a lost record or back-to-back starts not exercised");
    done = 1'b1;
  end

endmodule

module tb_xchk_selftest;

  localparam int N_WIDE = 256;
  bit done16, done20, done256;
  int errors16, errors20, errors256;
  int seed = 0;

  xchk_selftest_bench #(
      .N_PINS(16)
  ) u_bench16 (
      .done  (done16),
      .errors(errors16)
  );
  xchk_selftest_bench #(
      .N_PINS(20)
  ) u_bench20 (
      .done  (done20),
      .errors(errors20)
  );
  xchk_selftest_bench #(
      .N_PINS    (N_WIDE),
      .RUN_CYCLES(10000)
  ) u_bench256 (
      .done  (done256),
      .errors(errors256)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_selftest seed=%0d", seed);
    wait (done16 && done20 && done256);
    if (errors16 == 0 && errors20 == 0 && errors256 == 0)
      $display("PASS tb_xchk_selftest seed=%0d", seed);
    else
      $fatal(
          1,
          "FAIL tb_xchk_selftest seed=%0d: %0d + %0d + %0d errors",
          seed,
          errors16,
          errors20,
          errors256
      );
    $finish;
  end

endmodule
