+incdir+rtl
rtl/vox_sync_bit.v
rtl/vox_clk_mux.v
rtl/vox_cfg_front.v
rtl/vox_evt_arb.v
rtl/vox_jtag_master_tap_next.v
rtl/vox_jtag_master_move.v
rtl/vox_jtag_master_cmd.v
rtl/vox_jtag_master_tck.v
rtl/vox_jtag_master_tdo.v
rtl/vox_jtag_master.v
rtl/vox_lbist_pattern.v
rtl/vox_lbist_check.v
rtl/vox_lbist_seq.v
rtl/vox_lbist_tap_sel.v
rtl/vox_lbist_rec.v
rtl/vox_lbist_cfg_ctrl.v
rtl/vox_lbist.v
