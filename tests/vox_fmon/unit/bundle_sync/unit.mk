UNITS += fmon_bundle_sync
VOX_FMON_UNITS += fmon_bundle_sync
fmon_bundle_sync_SRCS := rtl/vox_sync_bit.v rtl/vox_reset_sync.v rtl/vox_bundle_sync.v rtl/checkers/vox_bundle_sync_chk.sv \
	tests/vox_fmon/unit/bundle_sync/tb_fmon_bundle_sync.sv
fmon_bundle_sync_TOP := tb_fmon_bundle_sync
fmon_bundle_sync_SEEDS := 1 2 3 5 7 20261218
