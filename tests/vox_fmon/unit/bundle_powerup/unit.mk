UNITS += fmon_bundle_powerup
VOX_FMON_UNITS += fmon_bundle_powerup
fmon_bundle_powerup_SRCS := rtl/vox_sync_bit.v rtl/vox_bundle_sync.v rtl/checkers/vox_bundle_sync_chk.sv \
	tests/vox_fmon/unit/bundle_powerup/tb_fmon_bundle_powerup.sv
fmon_bundle_powerup_TOP := tb_fmon_bundle_powerup
# Seeds 1 and 2 power up with three transitions between the request and the
# acknowledge; other seeds with a random ring state.
fmon_bundle_powerup_SEEDS := 1 2 3 20261218
