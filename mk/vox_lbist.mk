# Companion block vox_lbist: lint and elab join once its file list exists;
# its unit tests (tests/vox_lbist/unit/<unit>/unit.mk, which append <unit>
# to UNITS and to VOX_LBIST_UNITS: pattern, clk_mux, clk_mux_pending,
# check, cfg_ctrl) and top-level tests (tests/vox_lbist/top.mk, which
# appends top-lbist-<test> to VOX_LBIST_TOP_TESTS) make test-vox_lbist.
VOX_LBIST_UNITS :=
VOX_LBIST_TOP_TESTS :=
include $(sort $(wildcard tests/vox_lbist/unit/*/unit.mk))
include $(sort $(wildcard tests/vox_lbist/*.mk))

# A block without tests fails its test target rather than passing empty.
.PHONY: test-vox_lbist
test-vox_lbist: $(addprefix unit-,$(VOX_LBIST_UNITS)) $(VOX_LBIST_TOP_TESTS)
	@[ -n "$(strip $(VOX_LBIST_UNITS)$(VOX_LBIST_TOP_TESTS))" ] || { echo "FAIL test-vox_lbist: no tests"; exit 1; }

ifneq ($(wildcard rtl/vox_lbist.f),)
BLOCKS += vox_lbist
BLOCK_TESTS += test-vox_lbist
endif
