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

# System-side ports: 20% of the clk_sys period outside the block each way
# for setup. For hold, an input may change at the clock edge itself (no
# neighbour's minimum is assumed: -min 0), and an output must hold for the
# receiver's hold time, here an ASAP7 DFFHQNx1's (at most 37.6 ps at WC and
# 21.8 ps at BC for clock and data slews up to 80 ps), taken as 40 ps. An
# output's minimum delay is the negative of that hold time.
set sys_io_delay [expr {0.2 * $clk_sys_period}]
set rx_hold 40
set sys_inputs [get_ports {rst_sys s_cfg_valid s_cfg_data* m_evt_ready}]
set sys_outputs [get_ports {s_cfg_ready m_evt_valid m_evt_data* guard_tripped}]
set_input_delay -max $sys_io_delay -clock clk_sys $sys_inputs
set_input_delay -min 0 -clock clk_sys $sys_inputs
set_output_delay -max $sys_io_delay -clock clk_sys $sys_outputs
set_output_delay -min [expr {-$rx_hold}] -clock clk_sys $sys_outputs

# Pin-side ports: core_o/core_oe -> pad_o/pad_oe and pad_i -> core_i are
# combinational through the pad mux; timing them against clk_sys bounds each
# of those paths to the clk_sys period less both port delays.
# Hold as for the system-side ports.
set pin_inputs [get_ports {core_o* core_oe* pad_i*}]
set pin_outputs [get_ports {pad_o* pad_oe* core_i*}]
set_input_delay -max $sys_io_delay -clock clk_sys $pin_inputs
set_input_delay -min 0 -clock clk_sys $pin_inputs
set_output_delay -max $sys_io_delay -clock clk_sys $pin_outputs
set_output_delay -min [expr {-$rx_hold}] -clock clk_sys $pin_outputs

# TAP ports: the tester drives tms, tdi and (with tck running) trst_n from
# the tck falling edge and samples tdo on the rising edge; 20% of the tck
# period each way for setup, and for hold an input changing at the falling
# edge itself and the receiver's hold time at tdo and tdo_oe. trst_n asserts
# the TAP asynchronously, but with tck running the specification requires it
# to change with tms timing, which this delay times: recovery and removal at
# the TAP flops, and, since the sign-off and flow STA time asynchronous set
# and clear arcs (sta_preset_clear_arcs_enabled), the paths it starts
# through those flops into the event FIFO and to tdo and tdo_oe.
set tap_io_delay [expr {0.2 * $tck_period}]
set tap_inputs [get_ports {tms tdi trst_n}]
set tap_outputs [get_ports {tdo tdo_oe}]
set_input_delay -max $tap_io_delay -clock tck -clock_fall $tap_inputs
set_input_delay -min 0 -clock tck -clock_fall $tap_inputs
set_output_delay -max $tap_io_delay -clock tck $tap_outputs
set_output_delay -min [expr {-$rx_hold}] -clock tck $tap_outputs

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

# trst_n's paths through the asynchronous clear and preset arcs of the EXTEST
# latch, the Test-Logic-Reset flop and the activity toggle end in clk_sys
# (their level and toggle synchronizers, and the pad mux to pad_o, pad_oe).
# trst_n is timed to tck only while tck runs and has no phase relation to
# clk_sys: like every crossing, each such path is bound to one clk_sys period
# from trst_n's arrival, so the tck input delay is added back.
set_max_delay [expr {$clk_sys_period + $tap_io_delay}] -ignore_clock_latency \
  -from [get_ports trst_n] -to [get_clocks clk_sys]
