+incdir+rtl
rtl/vox_sync_bit.v
rtl/vox_regfile.v
rtl/vox_evt_arb.v
rtl/vox_jtag_master_tap_next.v
rtl/vox_jtag_master_move.v
rtl/vox_jtag_master_cmd.v
rtl/vox_jtag_master_tck.v
rtl/vox_jtag_master_tdo.v
rtl/vox_jtag_master.v
rtl/vox_spi2jtag_crc8.v
rtl/vox_spi2jtag_spi.v
rtl/vox_spi2jtag_frame.v
rtl/vox_spi2jtag_cmd_fifo.v
rtl/vox_spi2jtag_tdo_fifo.v
rtl/vox_spi2jtag_regs.v
rtl/vox_spi2jtag.v
