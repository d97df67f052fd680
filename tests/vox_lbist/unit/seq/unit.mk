# vox_lbist sequencer against the specification's program (every s_cmd word)
# with models of the engine, checker and selector handshakes, a stop at every
# command word and in both waits (END's TRST), the guard watch and run_cycles
# at every edge: defaults, and 5 pins, no inputs, 8-bit IR, nonzero SAFE_O,
# AUTO_START 1, in one testbench.
# Case program: every check but one; case reset_strobe: all of them, also
# run_start low at edges that sample rst_sys high (AUTO_START 1 holds its
# request through reset).
UNITS += lbist_seq lbist_seq_reset_strobe
VOX_LBIST_UNITS += lbist_seq lbist_seq_reset_strobe
lbist_seq_SRCS := rtl/vox_lbist_seq.v rtl/checkers/vox_lbist_seq_chk.sv \
	tests/vox_lbist/unit/seq/tb_lbist_seq.sv
lbist_seq_TOP := tb_lbist_seq
lbist_seq_SEEDS := 1 2 20261219
lbist_seq_ARGS := +case=program
lbist_seq_reset_strobe_SRCS := $(lbist_seq_SRCS)
lbist_seq_reset_strobe_TOP := tb_lbist_seq
lbist_seq_reset_strobe_SEEDS := 1 2 20261219
lbist_seq_reset_strobe_ARGS := +case=reset_strobe
$(BUILD)/unit/lbist_seq/Vtb_lbist_seq: rtl/vox_lbist_defs.vh rtl/vox_jtag_master_defs.vh rtl/vox_defs.vh
$(BUILD)/unit/lbist_seq_reset_strobe/Vtb_lbist_seq: rtl/vox_lbist_defs.vh rtl/vox_jtag_master_defs.vh rtl/vox_defs.vh
