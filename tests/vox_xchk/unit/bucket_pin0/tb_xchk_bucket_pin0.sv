// vox_xchk_bucket's MISMATCH record when only mismatch_any says "disagree"
// (a stuck path: no flag outside the check mask) while pin 0 is the checked
// pin with its injected flags set: the specification's record is pin 0 with
// both flags 0 (the injected pin left out), A's values equal to B's.

module tb_xchk_bucket_pin0;

  `include "vox_xchk_defs.vh"

  localparam int N_PINS = 16;
  localparam int CLK_HALF = 5;
  localparam int TRIALS = 20;

  logic clk_sys = 1'b0;
  logic rst_sys = 1'b1;
  logic mismatch_any = 1'b0;
  logic [N_PINS-1:0] diff_o = '0;
  logic [N_PINS-1:0] diff_oe = '0;
  logic [N_PINS-1:0] stage_b_o = '0;
  logic [N_PINS-1:0] stage_b_oe = '0;
  logic [N_PINS-1:0] check_mask = '0;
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
      .selftest_fail(1'b0),
      .weight       (8'd4),
      .limit        (16'd1000),
      .fault_level  (16'd996),
      .force_safe   (force_safe),
      .fault        (fault),
      .fault_cause  (fault_cause),
      .disc_count   (disc_count),
      .m_rec_valid  (m_rec_valid),
      .m_rec_ready  (1'b1),
      .m_rec_data   (m_rec_data)
  );

  task automatic tick();
    #(CLK_HALF);
    clk_sys = 1'b1;
    #(CLK_HALF);
    clk_sys = 1'b0;
  endtask

  int seed = 0;
  int errors = 0;
  logic [31:0] expected;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_bucket_pin0 seed=%0d", seed);
    for (int t = 0; t < TRIALS; t++) begin
      rst_sys = 1'b1;
      tick();
      rst_sys = 1'b0;
      // The counter is empty: the next counted compare makes MISMATCH.
      stage_b_o = N_PINS'($urandom);
      stage_b_oe = N_PINS'($urandom);
      check_mask = 16'd1;
      diff_o = 16'd1;
      diff_oe = {15'd0, 1'($urandom_range(1))};
      mismatch_any = 1'b1;
      expected = '0;
      expected[EVT_TYPE_MSB:EVT_TYPE_LSB] = EVT_MISMATCH;
      expected[MISMATCH_A_O_BIT] = stage_b_o[0];
      expected[MISMATCH_A_OE_BIT] = stage_b_oe[0];
      expected[MISMATCH_B_O_BIT] = stage_b_o[0];
      expected[MISMATCH_B_OE_BIT] = stage_b_oe[0];
      tick();
      mismatch_any = 1'b0;
      check_mask = '0;
      diff_o = '0;
      diff_oe = '0;
      #1;
      if (!m_rec_valid || m_rec_data !== expected) begin
        errors++;
        $display("FAIL trial %0d: record valid=%b %h, expected %h", t, m_rec_valid, m_rec_data,
                 expected);
      end
      tick();
    end
    $display("FIGURE bucket_pin0_mismatch_any_only_records_as_specified value=%0d/%0d target=all",
             TRIALS - errors, TRIALS);
    if (errors == 0) $display("PASS tb_xchk_bucket_pin0 seed=%0d", seed);
    else $fatal(1, "FAIL tb_xchk_bucket_pin0 seed=%0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
