UNITS += ir ir_len8 ir_len3
ir_SRCS := tests/unit/common/tck_tb_pkg.sv rtl/vox_sync_bit.v rtl/vox_scan_ir.v \
	rtl/checkers/vox_scan_ir_chk.sv tests/unit/ir/tb_ir.sv
ir_TOP := tb_ir
ir_SEEDS := 1 2 3 20261218
# Other parameter sets of the same testbench: IR_LEN = 8 with other opcodes,
# and IR_LEN = 3, the shortest legal length.
ir_len8_SRCS := $(ir_SRCS)
ir_len8_TOP := tb_ir_len8
ir_len8_SEEDS := 1 2 3 20261218
ir_len3_SRCS := $(ir_SRCS)
ir_len3_TOP := tb_ir_len3
ir_len3_SEEDS := 1 2 3 20261218
