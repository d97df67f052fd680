// Unit test of vox_xchk_pin_compare against the specification's unit table:
// raw_o = view_o xor b_o and raw_oe = view_oe xor b_oe, for every input
// combination, then random inputs. Combinational: no clock or reset inside.

module tb_xchk_pin_compare;

  localparam int NUM_INPUTS = 4;
  localparam int RANDOM_STEPS = 2000;
  localparam int STEP = 5;
  localparam int WATCHDOG_STEPS = 10000;

  logic view_o = 1'b0, view_oe = 1'b0, b_o = 1'b0, b_oe = 1'b0;
  wire raw_o, raw_oe;
  int errors = 0;
  int steps = 0;
  int combos_seen = 0;
  bit seen[1<<NUM_INPUTS];
  int seed = 0;

  vox_xchk_pin_compare u_dut (
      .view_o (view_o),
      .view_oe(view_oe),
      .b_o    (b_o),
      .b_oe   (b_oe),
      .raw_o  (raw_o),
      .raw_oe (raw_oe)
  );

  task automatic apply(input logic [NUM_INPUTS-1:0] v);
    {view_o, view_oe, b_o, b_oe} = v;
    #(STEP);
    steps++;
    if (steps > WATCHDOG_STEPS) $fatal(1, "FAIL watchdog: %0d steps", steps);
    if (!seen[v]) combos_seen++;
    seen[v] = 1'b1;
    if (raw_o !== (view_o ^ b_o) || raw_oe !== (view_oe ^ b_oe)) begin
      errors++;
      $display("FAIL inputs %b: raw_o=%b raw_oe=%b", v, raw_o, raw_oe);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("tb_xchk_pin_compare seed=%0d", seed);
    for (int v = 0; v < (1 << NUM_INPUTS); v++) apply(NUM_INPUTS'(v));
    for (int i = 0; i < RANDOM_STEPS; i++) apply(NUM_INPUTS'($urandom));
    $display("FIGURE pin_compare_input_combinations value=%0d/%0d mismatches=%0d target=0",
             combos_seen, 1 << NUM_INPUTS, errors);
    if (errors == 0 && combos_seen == (1 << NUM_INPUTS))
      $display("PASS tb_xchk_pin_compare seed=%0d", seed);
    else $fatal(1, "FAIL tb_xchk_pin_compare seed=%0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
