`verilator_config
// Nets the top-level harness reads (never writes) to compare the design with
// the reference model and to explain a failure.
public_flat_rd -module "vox_scan" -var "tap_state"
public_flat_rd -module "vox_scan" -var "tap_tlr"
public_flat_rd -module "vox_scan" -var "ir_value"
public_flat_rd -module "vox_scan" -var "instr_extest"
public_flat_rd -module "vox_scan" -var "upd_o"
public_flat_rd -module "vox_scan" -var "upd_oe"
public_flat_rd -module "vox_scan" -var "guard_override"
public_flat_rd -module "vox_scan" -var "cfg_lock"
public_flat_rd -module "vox_scan" -var "safe_o"
public_flat_rd -module "vox_scan" -var "safe_oe"
public_flat_rd -module "vox_scan" -var "stall_threshold"
public_flat_rd -module "vox_scan_stall_guard" -var "state_reg"
public_flat_rd -module "vox_scan_stall_guard" -var "stall_count_reg"
// Parameters, so that the harness can check at compile time that the
// Verilated top was built with the reference model's parameter set.
public_flat_rd -module "vox_scan" -var "N_BIDIR"
public_flat_rd -module "vox_scan" -var "N_IN"
public_flat_rd -module "vox_scan" -var "IR_LEN"
public_flat_rd -module "vox_scan" -var "IDCODE"
public_flat_rd -module "vox_scan" -var "IDCODE_OP"
public_flat_rd -module "vox_scan" -var "SAMPLE_OP"
public_flat_rd -module "vox_scan" -var "EXTEST_OP"
public_flat_rd -module "vox_scan" -var "STALL_CYCLES"
public_flat_rd -module "vox_scan" -var "RESET_SAFE_O"
public_flat_rd -module "vox_scan" -var "RESET_SAFE_OE"
