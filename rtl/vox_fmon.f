+incdir+rtl
rtl/vox_sync_bit.v
rtl/vox_reset_sync.v
rtl/vox_regfile.v
rtl/vox_async_fifo.v
rtl/vox_bundle_sync.v
rtl/vox_fmon_limit_compare.v
rtl/vox_fmon_verdict.v
rtl/vox_fmon_counter.v
rtl/vox_cfg_front.v
rtl/vox_fmon_cfg_ctrl.v
rtl/vox_evt_arb.v
rtl/vox_fmon.v
