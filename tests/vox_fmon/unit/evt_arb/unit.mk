UNITS += fmon_evt_arb
VOX_FMON_UNITS += fmon_evt_arb
fmon_evt_arb_SRCS := rtl/vox_evt_arb.v rtl/checkers/vox_evt_arb_chk.sv \
	tests/vox_fmon/unit/evt_arb/tb_fmon_evt_arb.sv
fmon_evt_arb_TOP := tb_fmon_evt_arb
fmon_evt_arb_SEEDS := 1 2 3 20261218
