# vox_lbist timing constraints, ASAP7 (time unit ps): clk_sys 400 MHz, the
# external TCK 50 MHz (asynchronous to clk_sys), and the engine's TCK, a
# clk_sys flop divided by 2 x HALF (8 at the default HALF = 4). Every
# exception states its reason.

set clk_sys_period 2500
set ext_tck_period 20000

create_clock -name clk_sys -period $clk_sys_period [get_ports clk_sys]
create_clock -name ext_tck -period $ext_tck_period [get_ports ext_tck]
# The engine's TCK flop (net eng_tck at the top level) clocks the clock
# switch's side-1 falling-edge flops. Its edges are clk_sys edges, a period
# of 8 at HALF = 4. The flop is found by its net, whose name synthesis keeps,
# not by its instance name, which synthesis makes up.
create_generated_clock -name eng_tck -source [get_ports clk_sys] -divide_by 8 \
  [get_pins -of_objects [get_nets eng_tck] -filter "direction == output"]

# Before clock-tree synthesis: setup margin for jitter and skew, hold margin
# for skew alone, and a realistic clock slew at the flops.
set_clock_uncertainty -setup 100 [get_clocks {clk_sys ext_tck eng_tck}]
set_clock_uncertainty -hold 30 [get_clocks {clk_sys ext_tck eng_tck}]
set_clock_transition 30 [get_clocks {clk_sys ext_tck eng_tck}]

# Ports are driven by a small buffer and drive a few fF, so that input slews
# and output loads are not ideal.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [delete_from_list [all_inputs] [get_ports {clk_sys ext_tck}]]
set_load 3 [all_outputs]

# System-side ports: 20% of the clk_sys period outside the block each way.
# tgt_guard_tripped is the target's clk_sys flop (vox_scan) and enters a
# vox_sync_bit only.
set sys_io_delay [expr {0.2 * $clk_sys_period}]
set_input_delay $sys_io_delay -clock clk_sys \
  [get_ports {rst_sys s_cfg_valid s_cfg_data* m_evt_ready tgt_guard_tripped}]
set_output_delay $sys_io_delay -clock clk_sys \
  [get_ports {s_cfg_ready m_evt_valid m_evt_data* lbist_busy lbist_done lbist_pass}]

# TAP ports while the external tester owns the target: it drives ext_tms,
# ext_tdi and (with TCK running) ext_trst_n from the ext_tck falling edge
# and samples ext_tdo/ext_tdo_oe at the rising edge; the target changes
# tgt_tdo/tgt_tdo_oe at its falling edge and samples tgt_tms, tgt_tdi and
# tgt_trst_n at its rising edge. 20% of the TCK period outside the block
# each way; the paths through the block are combinational muxes.
set tap_io_delay [expr {0.2 * $ext_tck_period}]
set_input_delay $tap_io_delay -clock ext_tck -clock_fall \
  [get_ports {ext_tms ext_tdi ext_trst_n tgt_tdo tgt_tdo_oe}]
set_output_delay $tap_io_delay -clock ext_tck \
  [get_ports {ext_tdo ext_tdo_oe tgt_tms tgt_tdi tgt_trst_n}]
# The same target-side ports while the engine owns the target: its pins are
# clk_sys flops and tgt_tdo enters the engine's vox_sync_bit; the round-trip
# rule of doc/vox_jtag_master.rst counts this delay.
set_input_delay $sys_io_delay -clock clk_sys -add_delay [get_ports {tgt_tdo}]
set_output_delay $sys_io_delay -clock clk_sys -add_delay \
  [get_ports {tgt_tms tgt_tdi tgt_trst_n}]
# tgt_tck is the clock switch's output: a clock, not data. Timing it as
# data against clk_sys bounds the switch's gates and the port wire to one
# clk_sys period (the engine's TCK edges are clk_sys edges).
set_output_delay $sys_io_delay -clock clk_sys [get_ports tgt_tck]

# Crossings between the asynchronous clocks (clk_sys or eng_tck against
# ext_tck) and between clk_sys and the falling-edge flops of the clock
# switch (sel, force and kill into the side flops; their enables back into
# vox_sync_bit): all are synchronized, so no phase relation applies. Bound
# each data path to one clk_sys period without clock latency (OpenSTA's
# form of a datapath-only max delay), so that a synchronizer sees a fresh
# value within a cycle, and drop the meaningless hold checks.
foreach {from to} {clk_sys ext_tck ext_tck clk_sys clk_sys eng_tck eng_tck clk_sys \
                   eng_tck ext_tck ext_tck eng_tck} {
  set_max_delay $clk_sys_period -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
  set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
}

# Paths that exist only for the master that does not own the target. The
# mux selects (owned, trst_sel, ignore; clk_sys flops) change only while the
# path they open is unused, so each port pair is timed against the clock of
# the master that uses it and not against the other:
# - ext_tms, ext_tdi reach the target only while the external tester owns it;
# - ext_trst_n enters its vox_sync_bit asynchronously (no phase relation to
#   clk_sys) and reaches the target only while the external tester owns it;
# - tgt_tdo reaches the engine's vox_sync_bit asynchronously while the
#   tester owns the target, and ext_tdo only matters while ext_tdo_oe is
#   high, which is only while the tester owns the target;
# - the engine's pins, the selects and rst_hold reach the target-side ports
#   against the external TCK only while the engine owns the target or
#   during rst_sys.
set_false_path -from [get_ports {ext_tms ext_tdi ext_trst_n}] -to [get_clocks clk_sys]
set_false_path -from [get_clocks ext_tck] -through [get_ports tgt_tdo] -to [get_clocks clk_sys]
set_false_path -from [get_clocks clk_sys] -through [get_ports tgt_tdo] -to [get_clocks ext_tck]
set_false_path -from [get_clocks clk_sys] \
  -through [get_ports {tgt_tms tgt_tdi tgt_trst_n ext_tdo_oe}] -to [get_clocks ext_tck]
