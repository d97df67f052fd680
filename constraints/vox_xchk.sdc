# vox_xchk timing constraints, ASAP7 (time unit ps): clk_sys 400 MHz, the
# block's only clock. Every port is registered inside the block; there are no
# timing exceptions.

set clk_sys_period 2500

create_clock -name clk_sys -period $clk_sys_period [get_ports clk_sys]

# Before clock-tree synthesis: setup margin for jitter and skew, hold margin
# for skew alone (jitter does not act between the launch and capture of one
# edge), and a realistic clock slew at the flops.
set_clock_uncertainty -setup 100 [get_clocks clk_sys]
set_clock_uncertainty -hold 30 [get_clocks clk_sys]
set_clock_transition 30 [get_clocks clk_sys]

# Ports are driven by a small buffer and drive a few fF, so that input slews
# and output loads are not ideal.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs] [get_ports clk_sys]]
set_load 3 [all_outputs]

# 20% of the clk_sys period outside the block each way for setup. The channel
# inputs come from the two redundant channels' output flops in the same clock
# domain; the checked outputs go to the pins (or to vox_scan's core_o and
# core_oe, which are combinational through its pad mux). For hold, an input
# may change at the clock edge itself (no neighbour's minimum is assumed:
# -min 0), and an output must hold for the receiver's hold time, here an
# ASAP7 DFFHQNx1's (at most 37.6 ps at WC and 21.8 ps at BC for clock and
# data slews up to 80 ps), taken as 40 ps. An output's minimum delay is the
# negative of that hold time.
set sys_io_delay [expr {0.2 * $clk_sys_period}]
set rx_hold 40
set sys_inputs [get_ports {rst_sys a_o* a_oe* b_o* b_oe* s_cfg_valid s_cfg_data* m_evt_ready}]
set sys_outputs [get_ports {out_o* out_oe* fault s_cfg_ready m_evt_valid m_evt_data*}]
set_input_delay -max $sys_io_delay -clock clk_sys $sys_inputs
set_input_delay -min 0 -clock clk_sys $sys_inputs
set_output_delay -max $sys_io_delay -clock clk_sys $sys_outputs
set_output_delay -min [expr {-$rx_hold}] -clock clk_sys $sys_outputs
