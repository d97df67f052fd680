# Top-level tests: vox_scan with its bound checkers is Verilated once per
# parameter set (tests/top/params.mk) into a library under
# $(BUILD)/top<suffix>/obj, and each test links it with the C++ harness and
# reference model into its own binary. Other top-level makefiles may use
# $(call TOP_BINARY,OUTPUT,TEST_SOURCES) for the default set,
# $(call TOP_BINARY_SET,OUTPUT,TEST_SOURCES,SET) for another, and
# $(call TOP_RUN_RULES,TARGET,BINARY,LOG_FOLDER,TIMEOUT,SEEDS,ARGS) for a
# target that runs a binary on its seeds.
include tests/top/params.mk

TOP_VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
TOP_HARNESS_DEPS := tests/top/top_harness.h tests/top/top_harness.cpp $(wildcard tests/model/*.h)
# Seeds are fixed and named so that a failure can be replayed.
TOP_SEEDS := 1 2 20261218
# Per-seed time limit in seconds.
TOP_TIMEOUT := 300

define TOP_SET_RULES
TOP_BUILD_$(1) := $(BUILD)/top$(TOP_SUFFIX_$(1))
TOP_OBJ_$(1) := $(BUILD)/top$(TOP_SUFFIX_$(1))/obj
TOP_LIB_$(1) := $(BUILD)/top$(TOP_SUFFIX_$(1))/obj/libVvox_scan.a
TOP_CXXFLAGS_$(1) := -std=c++17 -O2 -Wall -Wno-unused-variable \
	-isystem $(BUILD)/top$(TOP_SUFFIX_$(1))/obj -isystem $(TOP_VERILATOR_ROOT)/include \
	-isystem $(TOP_VERILATOR_ROOT)/include/vltstd -I$(call top_param_dir,$(1)) \
	-Itests/model -Itests/top

$(BUILD)/top$(TOP_SUFFIX_$(1))/obj/libVvox_scan.a: $(RTL_FILES) $(CHK_FILES) $(DEFS) \
		tests/top/top_public.vlt $(call top_param_header,$(1))
	@mkdir -p $$(@D)
	verilator --cc --build --assert -j 2 -Irtl --top-module vox_scan \
		--x-initial unique --x-assign unique -Wno-lint -Wno-style -CFLAGS -O2 \
		-f $(call top_param_options,$(1)) \
		-Mdir $$(@D) tests/top/top_public.vlt $(RTL_FILES) $(CHK_FILES) \
		> $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach s,$(TOP_PARAM_SETS),$(eval $(call TOP_SET_RULES,$(s))))

# The default set under its historical names.
TOP_BUILD := $(TOP_BUILD_default)
TOP_OBJ := $(TOP_OBJ_default)
TOP_LIB := $(TOP_LIB_default)
TOP_CXXFLAGS := $(TOP_CXXFLAGS_default)

define TOP_BINARY_SET
$(1): $(2) $(TOP_HARNESS_DEPS) $(call top_param_header,$(3)) $(TOP_LIB_$(3))
	@mkdir -p $$(@D)
	$$(CXX) $(TOP_CXXFLAGS_$(3)) -o $$@ $(2) tests/top/top_harness.cpp \
		$(TOP_LIB_$(3)) $(TOP_OBJ_$(3))/libverilated.a -pthread -latomic
endef
TOP_BINARY = $(call TOP_BINARY_SET,$(1),$(2),default)

define TOP_RUN_RULES
TOP_TESTS += $(1)
.PHONY: $(1)
$(1): $(2)
	tests/run_seeds.sh $(2) $(3) $(4) $(5) -- $(6)
endef

TOP_OWN_TESTS := stall sample tap corner
$(foreach t,$(TOP_OWN_TESTS),$(eval $(call TOP_BINARY,$(TOP_BUILD)/test_$(t),tests/top/test_$(t).cpp)))

TOP_TESTS += $(addprefix top-,$(TOP_OWN_TESTS))
.PHONY: $(addprefix top-,$(TOP_OWN_TESTS))
$(addprefix top-,$(TOP_OWN_TESTS)): top-%: $(TOP_BUILD)/test_%
	tests/run_seeds.sh $< $(TOP_BUILD)/logs/$* $(TOP_TIMEOUT) $(TOP_SEEDS)

# The same tests at the second parameter set.
TOP_P2_TESTS := stall sample tap corner
$(foreach t,$(TOP_P2_TESTS),$(eval $(call TOP_BINARY_SET,$(TOP_BUILD_p2)/test_$(t),tests/top/test_$(t).cpp,p2)))
$(foreach t,$(TOP_P2_TESTS),$(eval $(call TOP_RUN_RULES,top-$(t)-p2,$(TOP_BUILD_p2)/test_$(t),$(TOP_BUILD_p2)/logs/$(t),$(TOP_TIMEOUT),$(TOP_SEEDS),)))

# The BSDL file against the design. The file describes the default
# parameters only, so this test runs at the default set.
$(eval $(call TOP_BINARY,$(TOP_BUILD)/test_bsdl,tests/top/test_bsdl.cpp))
$(TOP_BUILD)/test_bsdl: doc/vox_scan.bsd
$(eval $(call TOP_RUN_RULES,top-bsdl,$(TOP_BUILD)/test_bsdl,$(TOP_BUILD)/logs/bsdl,$(TOP_TIMEOUT),$(TOP_SEEDS),+bsdl=doc/vox_scan.bsd +watchdog=2000000))

# tck faster than f_clk_sys / 4, at both parameter sets.
$(eval $(call TOP_BINARY,$(TOP_BUILD)/test_fasttck,tests/top/test_fasttck.cpp))
$(eval $(call TOP_BINARY_SET,$(TOP_BUILD_p2)/test_fasttck,tests/top/test_fasttck.cpp,p2))
$(eval $(call TOP_RUN_RULES,top-fasttck,$(TOP_BUILD)/test_fasttck,$(TOP_BUILD)/logs/fasttck,$(TOP_TIMEOUT),$(TOP_SEEDS),+watchdog=2500000))
$(eval $(call TOP_RUN_RULES,top-fasttck-p2,$(TOP_BUILD_p2)/test_fasttck,$(TOP_BUILD_p2)/logs/fasttck,$(TOP_TIMEOUT),$(TOP_SEEDS),+watchdog=2500000))
