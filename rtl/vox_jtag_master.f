+incdir+rtl
rtl/vox_sync_bit.v
rtl/vox_jtag_master_tap_next.v
rtl/vox_jtag_master_move.v
rtl/vox_jtag_master_cmd.v
rtl/vox_jtag_master_tck.v
rtl/vox_jtag_master_tdo.v
rtl/vox_jtag_master.v
