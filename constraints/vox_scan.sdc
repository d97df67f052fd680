# vox_scan timing constraints, ASAP7 (time unit ps): clk_sys 400 MHz, tck
# 50 MHz, asynchronous to each other. Every exception states its reason.

set clk_sys_period 2500
set tck_period 20000

create_clock -name clk_sys -period $clk_sys_period [get_ports clk_sys]
# Both tck edges are used: the controller and shift stages on the rising
# edge, the IR/BSR update latches and TDO retiming on the falling edge.
create_clock -name tck -period $tck_period [get_ports tck]

# Before clock-tree synthesis: setup margin for jitter and skew, hold margin
# for skew alone (jitter does not act between the launch and capture of one
# edge), and a realistic clock slew at the flops.
set_clock_uncertainty -setup 100 [get_clocks {clk_sys tck}]
set_clock_uncertainty -hold 30 [get_clocks {clk_sys tck}]
set_clock_transition 30 [get_clocks {clk_sys tck}]

# Ports are driven by a small buffer and drive a few fF, so that input slews
# and output loads are not ideal.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs] [get_ports {clk_sys tck}]]
set_load 3 [all_outputs]

# System-side ports: 20% of the clk_sys period outside the block each way.
set sys_io_delay [expr {0.2 * $clk_sys_period}]
set_input_delay $sys_io_delay -clock clk_sys [get_ports {rst_sys s_cfg_valid s_cfg_data* m_evt_ready}]
set_output_delay $sys_io_delay -clock clk_sys [get_ports {s_cfg_ready m_evt_valid m_evt_data* guard_tripped}]

# Pin-side ports: core_o/core_oe -> pad_o/pad_oe and pad_i -> core_i are
# combinational through the pad mux; timing them against clk_sys bounds each
# of those paths to the clk_sys period less both port delays.
set_input_delay $sys_io_delay -clock clk_sys [get_ports {core_o* core_oe* pad_i*}]
set_output_delay $sys_io_delay -clock clk_sys [get_ports {pad_o* pad_oe* core_i*}]

# TAP ports: the tester drives tms, tdi and (with tck running) trst_n from
# the tck falling edge and samples tdo on the rising edge; 20% of the tck
# period each way. trst_n asserts the TAP asynchronously, but with tck
# running the specification requires it to change with tms timing, which
# this delay times (recovery and removal at the TAP flops, the data paths it
# starts into the event FIFO).
set tap_io_delay [expr {0.2 * $tck_period}]
set_input_delay $tap_io_delay -clock tck -clock_fall [get_ports {tms tdi trst_n}]
set_output_delay $tap_io_delay -clock tck [get_ports {tdo tdo_oe}]

# Crossings between the two asynchronous clocks. They are all synchronized
# (Gray pointers, level and toggle synchronizers, reset synchronizer) or read
# only after a synchronized pointer (FIFO storage), so no phase relation
# applies: bound the data path to one clk_sys period without clock latency
# (OpenSTA's form of a datapath-only max delay) so that a synchronizer
# still sees a fresh value within a cycle and the Gray bits stay skew-free,
# and drop the meaningless hold check between unrelated clocks.
set_max_delay $clk_sys_period -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk_sys]
set_max_delay $clk_sys_period -ignore_clock_latency -from [get_clocks clk_sys] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk_sys]
set_false_path -hold -from [get_clocks clk_sys] -to [get_clocks tck]

# guard_override gates tdo_oe at the output (the only clk_sys -> tck-port
# path). The tester's output delay on tdo_oe is relative to tck, which has no
# phase relation to clk_sys; the override's own path to the pin keeps its
# one-clk_sys-period bound, so the tck output delay is added back here.
set_max_delay [expr {$clk_sys_period + $tap_io_delay}] -ignore_clock_latency \
  -from [get_clocks clk_sys] -to [get_ports tdo_oe]
