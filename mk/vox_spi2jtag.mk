# Companion block vox_spi2jtag: lint and elab join once its file list exists;
# its unit tests (tests/vox_spi2jtag/unit/<unit>/unit.mk, which append <unit>
# to UNITS and to VOX_SPI2JTAG_UNITS) and top-level tests
# (tests/vox_spi2jtag/*.mk, which append their targets to
# VOX_SPI2JTAG_TOP_TESTS) make test-vox_spi2jtag.
VOX_SPI2JTAG_UNITS :=
VOX_SPI2JTAG_TOP_TESTS :=
include $(sort $(wildcard tests/vox_spi2jtag/unit/*/unit.mk))
include $(sort $(wildcard tests/vox_spi2jtag/*.mk))

# A block without tests fails its test target rather than passing empty.
.PHONY: test-vox_spi2jtag
test-vox_spi2jtag: $(addprefix unit-,$(VOX_SPI2JTAG_UNITS)) $(VOX_SPI2JTAG_TOP_TESTS)
	@[ -n "$(strip $(VOX_SPI2JTAG_UNITS)$(VOX_SPI2JTAG_TOP_TESTS))" ] || { echo "FAIL test-vox_spi2jtag: no tests"; exit 1; }

ifneq ($(wildcard rtl/vox_spi2jtag.f),)
BLOCKS += vox_spi2jtag
BLOCK_TESTS += test-vox_spi2jtag
endif
