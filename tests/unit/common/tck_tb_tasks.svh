// TAP stimulus tasks shared by the TCK-side unit testbenches. Included inside
// a testbench module: they drive its tck-synchronous tms and tdi, walk its
// tap_state reference, and use its TCK_HALF (tck_tb_pkg helpers).

task automatic step(input logic tms_value, input logic tdi_value = 1'b0);
  @(negedge tck);
  tms = tms_value;
  tdi = tdi_value;
  @(posedge tck);
  #1;
endtask

task automatic goto_state(input logic [3:0] target);
  logic [31:0] path;
  int len;
  len = tap_path(tap_state, target, path);
  for (int i = 0; i < len; i++) step(path[i], 1'($urandom_range(0, 1)));
endtask

task automatic wait_inside_phase();
  if ($urandom_range(0, 1) != 0) @(posedge tck);
  else @(negedge tck);
  repeat (inside_phase(TCK_HALF)) #1;
endtask
