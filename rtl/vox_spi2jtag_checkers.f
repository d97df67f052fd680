rtl/checkers/vox_evt_arb_chk.sv
rtl/checkers/vox_jtag_master_chk.sv
rtl/checkers/vox_spi2jtag_spi_chk.sv
rtl/checkers/vox_spi2jtag_frame_chk.sv
rtl/checkers/vox_spi2jtag_cmd_fifo_chk.sv
rtl/checkers/vox_spi2jtag_tdo_fifo_chk.sv
rtl/checkers/vox_spi2jtag_regs_chk.sv
rtl/checkers/vox_spi2jtag_chk.sv
