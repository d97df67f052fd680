`verilator_config
// The JTAG harness drives ports only; it reads the TAP state register to
// compare it with the reference model after every tck edge.
public_flat_rd -module "vox_scan" -var "tap_state"
