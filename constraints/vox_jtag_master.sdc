# vox_jtag_master timing constraints, ASAP7 (time unit ps): clk_sys 400 MHz,
# the engine's only clock. TCK is a divided clk_sys driven from a flop, so
# every pin is a clk_sys data port here; there are no timing exceptions.

set clk_sys_period 2500

create_clock -name clk_sys -period $clk_sys_period [get_ports clk_sys]

# Before clock-tree synthesis: setup margin for jitter and skew, hold margin
# for skew alone, and a realistic clock slew at the flops.
set_clock_uncertainty -setup 100 [get_clocks clk_sys]
set_clock_uncertainty -hold 30 [get_clocks clk_sys]
set_clock_transition 30 [get_clocks clk_sys]

# Ports are driven by a small buffer and drive a few fF, so that input slews
# and output loads are not ideal.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs] [get_ports clk_sys]]
set_load 3 [all_outputs]

# System-side ports: 20% of the clk_sys period outside the block each way.
# The settings come from the instancing block's config registers, the
# streams from its FIFOs or sequencer.
set sys_io_delay [expr {0.2 * $clk_sys_period}]
set_input_delay $sys_io_delay -clock clk_sys \
  [get_ports {rst_sys cfg_half* cfg_sample_dly* s_cmd_valid s_cmd_data* m_tdo_ready m_err_ready err_clear}]
set_output_delay $sys_io_delay -clock clk_sys \
  [get_ports {s_cmd_ready m_tdo_valid m_tdo_data* m_err_valid m_err_data* status_*}]

# TAP pins: tck, tms, tdi and trst_n leave flops, with 20% of the period for
# the pad or the on-chip target's input. tdo is asynchronous to clk_sys and
# enters the first flop of its vox_sync_bit only; constraining it like a
# clk_sys input bounds the wire to that flop, which the round-trip rule of
# the specification counts in RT.
set_output_delay $sys_io_delay -clock clk_sys [get_ports {tck tms tdi trst_n}]
set_input_delay $sys_io_delay -clock clk_sys [get_ports tdo]
