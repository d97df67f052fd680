+incdir+rtl
rtl/vox_xchk_skew_line.v
rtl/vox_xchk_pin_compare.v
rtl/vox_xchk_compare.v
rtl/vox_xchk_bucket.v
rtl/vox_xchk_selftest.v
rtl/vox_cfg_front.v
rtl/vox_xchk_cfg_ctrl.v
rtl/vox_evt_arb.v
rtl/vox_xchk.v
