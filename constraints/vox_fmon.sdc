# vox_fmon timing constraints, ASAP7 (time unit ps): clk_sys 400 MHz, clk_ref
# constrained at 100 MHz (the defaults assume a 25 MHz reference, so the
# block keeps margin for a faster one), asynchronous to each other. Every
# exception states its reason.

set clk_sys_period 2500
set clk_ref_period 10000

create_clock -name clk_sys -period $clk_sys_period [get_ports clk_sys]
create_clock -name clk_ref -period $clk_ref_period [get_ports clk_ref]

# Before clock-tree synthesis: setup margin for jitter and skew, hold margin
# for skew alone, and a realistic clock slew at the flops.
set_clock_uncertainty -setup 100 [get_clocks {clk_sys clk_ref}]
set_clock_uncertainty -hold 30 [get_clocks {clk_sys clk_ref}]
set_clock_transition 30 [get_clocks {clk_sys clk_ref}]

# Ports are driven by a small buffer and drive a few fF, so that input slews
# and output loads are not ideal.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs] [get_ports {clk_sys clk_ref}]]
set_load 3 [all_outputs]

# System-side ports: 20% of the clk_sys period outside the block each way
# for setup. For hold, an input may change at the clock edge itself (no
# neighbour's minimum is assumed: -min 0), and an output must hold for the
# receiver's hold time, here an ASAP7 DFFHQNx1's (at most 37.6 ps at WC and
# 21.8 ps at BC for clock and data slews up to 80 ps), taken as 40 ps. An
# output's minimum delay is the negative of that hold time.
set sys_io_delay [expr {0.2 * $clk_sys_period}]
set rx_hold 40
set sys_inputs [get_ports {rst_sys s_cfg_valid s_cfg_data* m_evt_ready}]
set sys_outputs [get_ports {s_cfg_ready m_evt_valid m_evt_data* fault_sys}]
set_input_delay -max $sys_io_delay -clock clk_sys $sys_inputs
set_input_delay -min 0 -clock clk_sys $sys_inputs
set_output_delay -max $sys_io_delay -clock clk_sys $sys_outputs
set_output_delay -min [expr {-$rx_hold}] -clock clk_sys $sys_outputs

# Reference-side ports: the reference reset and the safety output, 20% of the
# clk_ref period outside the block each way for setup; hold as above.
set ref_io_delay [expr {0.2 * $clk_ref_period}]
set_input_delay -max $ref_io_delay -clock clk_ref [get_ports rst_ref]
set_input_delay -min 0 -clock clk_ref [get_ports rst_ref]
set_output_delay -max $ref_io_delay -clock clk_ref [get_ports fault]
set_output_delay -min [expr {-$rx_hold}] -clock clk_ref [get_ports fault]

# Crossings between the two asynchronous clocks. All are synchronized
# (the 2-bit Gray window index and levels through vox_sync_bit, the two
# bundle handshakes, Gray FIFO pointers, the FIFO write side's reset synchronizer) or
# read only while their qualifier has crossed (a bundle's held word, the FIFO
# storage), so no phase relation applies. Bound each data path to one clk_sys
# period without clock latency (OpenSTA's form of a datapath-only max delay):
# a synchronizer then sees a fresh value within a cycle of the faster clock,
# the Gray bits stay skew-free, and a held word settles long before its
# request has passed the destination's two synchronizer flops. The hold check
# between unrelated clocks means nothing and is dropped.
set_max_delay $clk_sys_period -ignore_clock_latency -from [get_clocks clk_ref] -to [get_clocks clk_sys]
set_max_delay $clk_sys_period -ignore_clock_latency -from [get_clocks clk_sys] -to [get_clocks clk_ref]
set_false_path -hold -from [get_clocks clk_ref] -to [get_clocks clk_sys]
set_false_path -hold -from [get_clocks clk_sys] -to [get_clocks clk_ref]
