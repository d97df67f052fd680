rtl/checkers/vox_scan_tap_ctrl_chk.sv
rtl/checkers/vox_scan_ir_chk.sv
rtl/checkers/vox_scan_bsr_chk.sv
rtl/checkers/vox_scan_dr_regs_chk.sv
rtl/checkers/vox_scan_tdo_chk.sv
rtl/checkers/vox_scan_pad_mux_chk.sv
rtl/checkers/vox_scan_stall_guard_chk.sv
rtl/checkers/vox_cfg_front_chk.sv
rtl/checkers/vox_scan_cfg_ctrl_chk.sv
rtl/checkers/vox_scan_evt_src_chk.sv
rtl/checkers/vox_async_fifo_chk.sv
rtl/checkers/vox_scan_evt_fifo_chk.sv
rtl/checkers/vox_evt_arb_chk.sv
rtl/checkers/vox_scan_chk.sv
rtl/checkers/vox_scan_cover.sv
