# Companion block vox_xchk: lint and elab join once its file list exists; its unit
# tests (tests/vox_xchk/unit/<unit>/unit.mk, which append <unit> to UNITS and to
# VOX_XCHK_UNITS) and top-level tests (tests/vox_xchk/*.mk, which append their
# targets to VOX_XCHK_TOP_TESTS) make test-vox_xchk.
VOX_XCHK_UNITS :=
VOX_XCHK_TOP_TESTS :=
include $(sort $(wildcard tests/vox_xchk/unit/*/unit.mk))
include $(sort $(wildcard tests/vox_xchk/*.mk))

# A block without tests fails its test target rather than passing empty.
.PHONY: test-vox_xchk
test-vox_xchk: $(addprefix unit-,$(VOX_XCHK_UNITS)) $(VOX_XCHK_TOP_TESTS)
	@[ -n "$(strip $(VOX_XCHK_UNITS)$(VOX_XCHK_TOP_TESTS))" ] || { echo "FAIL test-vox_xchk: no tests"; exit 1; }

ifneq ($(wildcard rtl/vox_xchk.f),)
BLOCKS += vox_xchk
BLOCK_TESTS += test-vox_xchk
endif
