# Top-level parameter sets. Each set is one list of NAME=VALUE pairs; make
# writes it, through tests/top/gen_params.sh, as the header the reference model
# and the harness read (vox_build_params.h) and as Verilator -G options, and
# the harness fails to compile if the Verilated top's parameters differ from
# the header. Included by top.mk and jtag.mk (hence the guard).
ifndef TOP_PARAM_SETS
TOP_PARAM_SETS := default p2

# The specification's defaults. This set passes no -G option: the RTL's own
# defaults are what it builds, and the compile-time check ties them to the
# specification's values below.
TOP_PARAMS_default := N_BIDIR=16 N_IN=4 IR_LEN=5 IDCODE=0x1B5CA0C3 IDCODE_OP=0x01 \
	SAMPLE_OP=0x02 EXTEST_OP=0x06 STALL_CYCLES=800000 RESET_SAFE_O=0x0 RESET_SAFE_OE=0x0
TOP_OVERRIDES_default := no
TOP_SUFFIX_default :=

# Second set: 20 pins (the second config bank partly used), 3 inputs, an
# 8-bit IR with other opcodes (EXTEST not all zeros) and another IDCODE, a
# short reset threshold and a nonzero reset safe set that reaches into the
# second bank.
TOP_PARAMS_p2 := N_BIDIR=20 N_IN=3 IR_LEN=8 IDCODE=0x2E7F3A95 IDCODE_OP=0xE1 \
	SAMPLE_OP=0x5A EXTEST_OP=0x9C STALL_CYCLES=200 RESET_SAFE_O=0x5A3C9 RESET_SAFE_OE=0xC3F0F
TOP_OVERRIDES_p2 := yes
TOP_SUFFIX_p2 := -p2

# One value of a set: $(call top_param,SET,NAME).
top_param = $(patsubst $(2)=%,%,$(filter $(2)=%,$(TOP_PARAMS_$(1))))

# Generated per set under $(BUILD)/params/<set>/.
top_param_dir = $(BUILD)/params/$(1)
top_param_header = $(BUILD)/params/$(1)/vox_build_params.h
top_param_options = $(BUILD)/params/$(1)/verilator_params.f

define TOP_PARAM_RULES
$(call top_param_header,$(1)): tests/top/params.mk tests/top/gen_params.sh
	tests/top/gen_params.sh $(call top_param_dir,$(1)) $(TOP_OVERRIDES_$(1)) $(TOP_PARAMS_$(1))
$(call top_param_options,$(1)): $(call top_param_header,$(1))
endef
$(foreach s,$(TOP_PARAM_SETS),$(eval $(call TOP_PARAM_RULES,$(s))))
endif
