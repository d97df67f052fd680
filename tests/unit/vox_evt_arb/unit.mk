# The common record arbiter vox_evt_arb at four parameter sets: N_IN = 3
# (vox_scan, vox_xchk), 2 (vox_fmon), the shortest (1) and the widest (8),
# each a wrapper top of one testbench, with its bound checker.
VOX_EVT_ARB_SRCS := rtl/vox_evt_arb.v rtl/checkers/vox_evt_arb_chk.sv \
	tests/unit/vox_evt_arb/tb_vox_evt_arb.sv

UNITS += vox_evt_arb vox_evt_arb_n1 vox_evt_arb_n2 vox_evt_arb_n8
vox_evt_arb_SRCS := $(VOX_EVT_ARB_SRCS)
vox_evt_arb_TOP := tb_vox_evt_arb
vox_evt_arb_SEEDS := 1 2 3 20261218
vox_evt_arb_n1_SRCS := $(VOX_EVT_ARB_SRCS)
vox_evt_arb_n1_TOP := tb_vox_evt_arb_n1
vox_evt_arb_n1_SEEDS := 1 2 3 20261218
vox_evt_arb_n2_SRCS := $(VOX_EVT_ARB_SRCS)
vox_evt_arb_n2_TOP := tb_vox_evt_arb_n2
vox_evt_arb_n2_SEEDS := 1 2 3 20261218
vox_evt_arb_n8_SRCS := $(VOX_EVT_ARB_SRCS)
vox_evt_arb_n8_TOP := tb_vox_evt_arb_n8
vox_evt_arb_n8_SEEDS := 1 2 3 20261218
