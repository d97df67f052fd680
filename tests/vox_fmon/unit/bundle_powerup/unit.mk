UNITS += fmon_bundle_powerup
VOX_FMON_UNITS += fmon_bundle_powerup
fmon_bundle_powerup_SRCS := rtl/vox_sync_bit.v rtl/vox_bundle_sync.v rtl/checkers/vox_bundle_sync_chk.sv \
	tests/vox_fmon/unit/bundle_powerup/tb_fmon_bundle_powerup.sv
fmon_bundle_powerup_TOP := tb_fmon_bundle_powerup
# Every seed is a known failure (README, known issues): resets of the
# specification's minimum length do not drain a power-up state with more than
# one transition in flight around the request/acknowledge ring.
fmon_bundle_powerup_SEEDS := 1:xfail 2:xfail 3:xfail 20261218:xfail
