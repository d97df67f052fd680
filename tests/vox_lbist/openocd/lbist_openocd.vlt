`verilator_config
// The server drives ports only; it reads the target's TAP state register to
// compare it with tests/model/tap_model.h after every external TCK edge.
public_flat_rd -module "vox_scan" -var "tap_state"
