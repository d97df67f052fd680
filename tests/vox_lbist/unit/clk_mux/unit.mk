# vox_clk_mux from its specification (STOP_CYCLES 16), one testbench, two
# cases: random clock modes and select changes within the stated protocol
# (lbist_clk_mux), and a forced side whose clock falls once just before a
# select change (lbist_clk_mux_pending).
UNITS += lbist_clk_mux lbist_clk_mux_pending
VOX_LBIST_UNITS += lbist_clk_mux lbist_clk_mux_pending
lbist_clk_mux_SRCS := rtl/vox_sync_bit.v rtl/vox_clk_mux.v rtl/checkers/vox_clk_mux_chk.sv \
	tests/vox_lbist/unit/clk_mux/tb_lbist_clk_mux.sv
lbist_clk_mux_TOP := tb_lbist_clk_mux
lbist_clk_mux_SEEDS := 1 2 20261219
lbist_clk_mux_ARGS := +case=random
lbist_clk_mux_pending_SRCS := $(lbist_clk_mux_SRCS)
lbist_clk_mux_pending_TOP := tb_lbist_clk_mux
lbist_clk_mux_pending_SEEDS := 1 2 20261219
lbist_clk_mux_pending_ARGS := +case=pending
