UNITS += fmon_verdict
VOX_FMON_UNITS += fmon_verdict
fmon_verdict_SRCS := rtl/vox_fmon_limit_compare.v rtl/vox_fmon_verdict.v \
	rtl/checkers/vox_fmon_verdict_chk.sv tests/vox_fmon/unit/verdict/tb_fmon_verdict.sv
fmon_verdict_TOP := tb_fmon_verdict
fmon_verdict_SEEDS := 1 2 3 20261218
