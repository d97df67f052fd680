# vox_lbist TAP selector (with its vox_clk_mux and ext_trst_n synchronizer)
# against the specification's takeover and hand-back rules: engine and
# external pins, trst_n switching, ext_tdo_oe gate, no runt on tgt_tck.
UNITS += lbist_tap_sel
VOX_LBIST_UNITS += lbist_tap_sel
lbist_tap_sel_SRCS := rtl/vox_sync_bit.v rtl/vox_clk_mux.v rtl/checkers/vox_clk_mux_chk.sv \
	rtl/vox_lbist_tap_sel.v rtl/checkers/vox_lbist_tap_sel_chk.sv \
	tests/vox_lbist/unit/tap_sel/tb_lbist_tap_sel.sv
lbist_tap_sel_TOP := tb_lbist_tap_sel
lbist_tap_sel_SEEDS := 1 2 20261219
