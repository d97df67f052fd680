# vox_scan_evt_fifo (the common FIFO at WIDTH 22, ADDR_WIDTH 2, record built on
# the read side) and vox_async_fifo alone at WIDTH 8, ADDR_WIDTH 3, both with
# the bound checkers of the two.
FIFO_SRCS := rtl/vox_sync_bit.v rtl/vox_reset_sync.v rtl/vox_regfile.v \
	rtl/vox_async_fifo.v rtl/vox_scan_evt_fifo.v \
	rtl/checkers/vox_async_fifo_chk.sv rtl/checkers/vox_scan_evt_fifo_chk.sv \
	tests/unit/evt_fifo/tb_evt_fifo.sv

UNITS += evt_fifo
evt_fifo_SRCS := $(FIFO_SRCS)
evt_fifo_TOP := tb_evt_fifo
evt_fifo_SEEDS := 1 2 3 20261218

UNITS += async_fifo_a3
async_fifo_a3_SRCS := $(FIFO_SRCS) tests/unit/evt_fifo/tb_async_fifo_a3.sv
async_fifo_a3_TOP := tb_async_fifo_a3
async_fifo_a3_SEEDS := 1 2 3 20261218
