# vox_spi2jtag timing constraints, ASAP7 (time unit ps): clk_sys 400 MHz, the
# block's only clock. SCLK is oversampled in clk_sys, so it is a data input
# here, not a clock. There are no timing exceptions.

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
set sys_io_delay [expr {0.2 * $clk_sys_period}]
set_input_delay $sys_io_delay -clock clk_sys [get_ports {rst_sys m_evt_ready}]
set_output_delay $sys_io_delay -clock clk_sys [get_ports {irq m_evt_valid m_evt_data*}]

# SPI pins. sclk, cs_n and mosi are asynchronous to clk_sys and enter the
# first flop of their vox_sync_bit only; constraining them like clk_sys
# inputs bounds the wire to that flop. cs_n also reaches miso_oe through one
# AND gate (the driver lets go with cs_n): with these delays that
# port-to-port path is bounded to 60% of the period, which the
# specification's MISO timing counts as one gate. miso leaves a flop.
set_input_delay $sys_io_delay -clock clk_sys [get_ports {sclk cs_n mosi}]
set_output_delay $sys_io_delay -clock clk_sys [get_ports {miso miso_oe}]

# TAP pins: tck, tms, tdi and trst_n leave the engine's flops; tdo enters the
# first flop of the engine's vox_sync_bit only, bounded the same way; the
# engine's round-trip rule counts that wire.
set_output_delay $sys_io_delay -clock clk_sys [get_ports {tck tms tdi trst_n}]
set_input_delay $sys_io_delay -clock clk_sys [get_ports tdo]
