# Common JTAG master engine vox_jtag_master (a shared unit that vox_lbist and
# vox_spi2jtag instance, linted, elaborated and tested like a block): lint and
# elab join once its file list exists; its unit tests
# (tests/vox_jtag_master/unit/<unit>/unit.mk, which append <unit> to UNITS and
# to VOX_JTAG_MASTER_UNITS) and any top-level tests (tests/vox_jtag_master/*.mk,
# which append their targets to VOX_JTAG_MASTER_TOP_TESTS) make
# test-vox_jtag_master.
VOX_JTAG_MASTER_UNITS :=
VOX_JTAG_MASTER_TOP_TESTS :=
include $(sort $(wildcard tests/vox_jtag_master/unit/*/unit.mk))
include $(sort $(wildcard tests/vox_jtag_master/*.mk))

# A unit without tests fails its test target rather than passing empty.
.PHONY: test-vox_jtag_master
test-vox_jtag_master: $(addprefix unit-,$(VOX_JTAG_MASTER_UNITS)) $(VOX_JTAG_MASTER_TOP_TESTS)
	@[ -n "$(strip $(VOX_JTAG_MASTER_UNITS)$(VOX_JTAG_MASTER_TOP_TESTS))" ] || { echo "FAIL test-vox_jtag_master: no tests"; exit 1; }

ifneq ($(wildcard rtl/vox_jtag_master.f),)
BLOCKS += vox_jtag_master
BLOCK_TESTS += test-vox_jtag_master
endif
