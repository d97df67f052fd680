+incdir+rtl
rtl/vox_sync_bit.v
rtl/vox_reset_sync.v
rtl/vox_regfile.v
rtl/vox_async_fifo.v
rtl/vox_scan_tap_ctrl.v
rtl/vox_scan_ir.v
rtl/vox_scan_dr_regs.v
rtl/vox_scan_bsr.v
rtl/vox_scan_tdo.v
rtl/vox_scan_pad_mux.v
rtl/vox_scan_stall_guard.v
rtl/vox_cfg_front.v
rtl/vox_scan_cfg_ctrl.v
rtl/vox_scan_evt_src.v
rtl/vox_scan_evt_fifo.v
rtl/vox_evt_arb.v
rtl/vox_scan.v
