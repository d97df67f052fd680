UNITS += fmon_bundle_powerup
VOX_FMON_UNITS += fmon_bundle_powerup
fmon_bundle_powerup_SRCS := rtl/vox_sync_bit.v rtl/vox_reset_sync.v rtl/vox_bundle_sync.v rtl/checkers/vox_bundle_sync_chk.sv \
	tests/vox_fmon/unit/bundle_powerup/tb_fmon_bundle_powerup.sv
fmon_bundle_powerup_TOP := tb_fmon_bundle_powerup
# Seed mod 3 picks the power-up order (destination first with the source's
# clock stopped, source first with the destination's stopped, overlapping);
# odd seeds power up with the source in WORD and the destination seeing it.
fmon_bundle_powerup_SEEDS := 1 2 3 4 5 6 20261218
