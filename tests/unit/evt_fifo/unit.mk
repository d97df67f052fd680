UNITS += evt_fifo
evt_fifo_SRCS := rtl/vox_sync_bit.v rtl/vox_reset_sync.v rtl/vox_regfile.v \
	rtl/vox_scan_evt_fifo.v rtl/checkers/vox_scan_evt_fifo_chk.sv \
	tests/unit/evt_fifo/tb_evt_fifo.sv
evt_fifo_TOP := tb_evt_fifo
evt_fifo_SEEDS := 1 2 3 20261218
