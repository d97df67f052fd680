UNITS += fmon_selftest
VOX_FMON_UNITS += fmon_selftest
fmon_selftest_SRCS := rtl/vox_fmon_limit_compare.v rtl/vox_fmon_verdict.v \
	rtl/checkers/vox_fmon_verdict_chk.sv tests/vox_fmon/unit/selftest/tb_fmon_selftest.sv
fmon_selftest_TOP := tb_fmon_selftest
fmon_selftest_SEEDS := 1 2 3 20261218
