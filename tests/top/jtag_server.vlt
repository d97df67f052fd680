`verilator_config
// The JTAG harness drives ports only; it reads the TAP state register to
// compare it with the reference model after every tck edge.
public_flat_rd -module "vox_scan" -var "tap_state"
// Parameters, so that the harness can check at compile time that the
// Verilated top was built with the parameter set it was compiled for.
public_flat_rd -module "vox_scan" -var "N_BIDIR"
public_flat_rd -module "vox_scan" -var "N_IN"
public_flat_rd -module "vox_scan" -var "IR_LEN"
public_flat_rd -module "vox_scan" -var "IDCODE"
public_flat_rd -module "vox_scan" -var "IDCODE_OP"
