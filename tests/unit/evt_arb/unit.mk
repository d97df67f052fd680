UNITS += evt_arb
evt_arb_SRCS := rtl/vox_evt_arb.v rtl/checkers/vox_evt_arb_chk.sv \
	tests/unit/evt_arb/tb_evt_arb.sv
evt_arb_TOP := tb_evt_arb
evt_arb_SEEDS := 1 2 3 20261218
