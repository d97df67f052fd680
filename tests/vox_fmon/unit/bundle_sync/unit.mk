UNITS += fmon_bundle_sync
VOX_FMON_UNITS += fmon_bundle_sync
fmon_bundle_sync_SRCS := rtl/vox_sync_bit.v rtl/vox_bundle_sync.v rtl/checkers/vox_bundle_sync_chk.sv \
	tests/vox_fmon/unit/bundle_sync/tb_fmon_bundle_sync.sv
fmon_bundle_sync_TOP := tb_fmon_bundle_sync
# 20261218 is a known failure (README, known issues): its power-up state has
# more than one transition in flight around the request/acknowledge ring, and
# resets of the specification's minimum length do not drain it.
fmon_bundle_sync_SEEDS := 1 2 3 20261218:xfail
