# Top-level tests: vox_scan with its bound checkers is Verilated once into a
# library under build/top/obj, and each test links it with the C++ harness
# and reference model into its own binary. Other top-level makefiles may use
# $(call TOP_BINARY,OUTPUT,TEST_SOURCES) for binaries of their own.
TOP_BUILD := $(BUILD)/top
TOP_OBJ := $(TOP_BUILD)/obj
TOP_LIB := $(TOP_OBJ)/libVvox_scan.a
TOP_VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
TOP_CXXFLAGS := -std=c++17 -O2 -Wall -Wno-unused-variable -isystem $(TOP_OBJ) \
	-isystem $(TOP_VERILATOR_ROOT)/include -isystem $(TOP_VERILATOR_ROOT)/include/vltstd \
	-Itests/model -Itests/top
TOP_HARNESS_DEPS := tests/top/top_harness.h tests/top/top_harness.cpp $(wildcard tests/model/*.h)
# Seeds are fixed and named so that a failure can be replayed.
TOP_SEEDS := 1 2 20261218
# Per-seed time limit in seconds.
TOP_TIMEOUT := 300

$(TOP_LIB): $(RTL_FILES) $(CHK_FILES) $(DEFS) tests/top/top_public.vlt
	@mkdir -p $(TOP_OBJ)
	verilator --cc --build --assert -j 2 -Irtl --top-module vox_scan \
		--x-initial unique --x-assign unique -Wno-lint -Wno-style -CFLAGS -O2 \
		-Mdir $(TOP_OBJ) tests/top/top_public.vlt $(RTL_FILES) $(CHK_FILES) \
		> $(TOP_OBJ)/build.log 2>&1 || { tail -n 40 $(TOP_OBJ)/build.log; exit 1; }

define TOP_BINARY
$(1): $(2) $(TOP_HARNESS_DEPS) $(TOP_LIB)
	@mkdir -p $$(@D)
	$$(CXX) $$(TOP_CXXFLAGS) -o $$@ $(2) tests/top/top_harness.cpp \
		$$(TOP_LIB) $$(TOP_OBJ)/libverilated.a -pthread -latomic
endef

TOP_OWN_TESTS := stall sample tap corner
$(foreach t,$(TOP_OWN_TESTS),$(eval $(call TOP_BINARY,$(TOP_BUILD)/test_$(t),tests/top/test_$(t).cpp)))

TOP_TESTS += $(addprefix top-,$(TOP_OWN_TESTS))
.PHONY: $(addprefix top-,$(TOP_OWN_TESTS))
$(addprefix top-,$(TOP_OWN_TESTS)): top-%: $(TOP_BUILD)/test_%
	tests/run_seeds.sh $< $(TOP_BUILD)/logs/$* $(TOP_TIMEOUT) $(TOP_SEEDS)
