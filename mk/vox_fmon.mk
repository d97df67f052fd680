# Companion block vox_fmon: lint and elab join once its file list exists; its unit
# tests (tests/vox_fmon/unit/<unit>/unit.mk, which append <unit> to UNITS and to
# VOX_FMON_UNITS) and top-level tests (tests/vox_fmon/*.mk, which append their
# targets to VOX_FMON_TOP_TESTS) make test-vox_fmon.
VOX_FMON_UNITS :=
VOX_FMON_TOP_TESTS :=
include $(sort $(wildcard tests/vox_fmon/unit/*/unit.mk))
include $(sort $(wildcard tests/vox_fmon/*.mk))

# A block without tests fails its test target rather than passing empty.
.PHONY: test-vox_fmon
test-vox_fmon: $(addprefix unit-,$(VOX_FMON_UNITS)) $(VOX_FMON_TOP_TESTS)
	@[ -n "$(strip $(VOX_FMON_UNITS)$(VOX_FMON_TOP_TESTS))" ] || { echo "FAIL test-vox_fmon: no tests"; exit 1; }

ifneq ($(wildcard rtl/vox_fmon.f),)
BLOCKS += vox_fmon
BLOCK_TESTS += test-vox_fmon
endif
