# Top-level JTAG checks: OpenOCD over remote_bitbang finds the TAP and reads
# IDCODE; sigrok's JTAG decoder re-decodes the harness's VCD of the TAP pins.
# The JTAG harness is built per parameter set (tests/top/params.mk); OpenOCD
# runs at both sets, each with its own config in tests/cases, and sigrok at
# the default set (its sequence file shifts the default IR length).
include tests/top/params.mk

JTAG_BUILD := $(BUILD)/jtag
JTAG_BIN := $(JTAG_BUILD)/jtag_server
JTAG_BUILD_p2 := $(BUILD)/jtag-p2
JTAG_BIN_p2 := $(JTAG_BUILD_p2)/jtag_server
# Fixed seeds of the random initial state and of the random TAP walk.
JTAG_SEEDS := 1 2 20261218
JTAG_SRCS := tests/top/jtag_server.cpp tests/top/jtag_server.vlt tests/model/tap_model.h \
	tests/model/vox_params.h

TOP_TESTS += top-openocd top-sigrok top-openocd-p2

# Same simulation options as the unit tests (assertions, random initial
# state), with a C++ main. The .vlt file makes tap_state and the parameters
# readable, nothing writable.
define JTAG_RULES
$(2): $(RTL_FILES) $(CHK_FILES) $(DEFS) $(JTAG_SRCS) $(call top_param_header,$(1))
	@mkdir -p $$(@D)
	verilator --cc --exe --build --timing --assert -j 2 -Irtl --top-module vox_scan \
		--x-initial unique --x-assign unique -Wno-lint -Wno-style \
		-f $(call top_param_options,$(1)) \
		-CFLAGS -O2 -CFLAGS -I$(CURDIR)/tests/model -CFLAGS -I$(abspath $(call top_param_dir,$(1))) \
		-Mdir $$(@D) -o jtag_server \
		tests/top/jtag_server.vlt $(RTL_FILES) $(CHK_FILES) $(CURDIR)/tests/top/jtag_server.cpp \
		> $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(eval $(call JTAG_RULES,default,$(JTAG_BIN)))
$(eval $(call JTAG_RULES,p2,$(JTAG_BIN_p2)))

# openocd_test.sh takes the expected IDCODE and IR length of the set.
jtag_expect = $(call top_param,$(1),IDCODE) $(call top_param,$(1),IR_LEN)
.PHONY: top-openocd top-sigrok top-openocd-p2
top-openocd: $(JTAG_BIN)
	@status=0; for seed in $(JTAG_SEEDS); do \
		tests/top/openocd_test.sh $(JTAG_BIN) tests/cases/openocd_vox_scan.cfg \
			$(JTAG_BUILD)/openocd/seed_$$seed $$seed $(call jtag_expect,default) || status=1; \
	done; exit $$status

top-openocd-p2: $(JTAG_BIN_p2)
	@status=0; for seed in $(JTAG_SEEDS); do \
		tests/top/openocd_test.sh $(JTAG_BIN_p2) tests/cases/openocd_vox_scan_p2.cfg \
			$(JTAG_BUILD_p2)/openocd/seed_$$seed $$seed $(call jtag_expect,p2) || status=1; \
	done; exit $$status

top-sigrok: $(JTAG_BIN)
	@status=0; for seed in $(JTAG_SEEDS); do \
		tests/top/sigrok_test.sh $(JTAG_BIN) tests/cases/sigrok_sequence.txt \
			$(JTAG_BUILD)/sigrok/seed_$$seed $$seed || status=1; \
	done; exit $$status
