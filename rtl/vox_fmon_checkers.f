rtl/checkers/vox_bundle_sync_chk.sv
rtl/checkers/vox_async_fifo_chk.sv
rtl/checkers/vox_fmon_verdict_chk.sv
rtl/checkers/vox_fmon_counter_chk.sv
rtl/checkers/vox_cfg_front_chk.sv
rtl/checkers/vox_fmon_cfg_ctrl_chk.sv
rtl/checkers/vox_evt_arb_chk.sv
rtl/checkers/vox_fmon_chk.sv
rtl/checkers/vox_fmon_props_chk.sv
