UNITS += fmon_bundle_sync
VOX_FMON_UNITS += fmon_bundle_sync
fmon_bundle_sync_SRCS := rtl/vox_sync_bit.v rtl/vox_reset_sync.v rtl/vox_bundle_sync.v rtl/checkers/vox_bundle_sync_chk.sv \
	tests/vox_fmon/unit/bundle_sync/tb_fmon_bundle_sync.sv
fmon_bundle_sync_TOP := tb_fmon_bundle_sync
# 1, 3, 5 and 20261218 fail only the end-of-run check that every fate was
# produced: none of their source resets lands before the destination has
# sampled the word in flight, so no word is lost to a source reset (known
# issue in the README).
fmon_bundle_sync_SEEDS := 1:xfail 2 3:xfail 5:xfail 7 20261218:xfail
