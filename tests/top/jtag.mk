# Top-level JTAG checks: OpenOCD over remote_bitbang finds the TAP and reads
# IDCODE; sigrok's JTAG decoder re-decodes the harness's VCD of the TAP pins.
JTAG_BUILD := $(BUILD)/jtag
JTAG_BIN := $(JTAG_BUILD)/jtag_server
# Fixed seeds of the random initial state and of the random TAP walk.
JTAG_SEEDS := 1 2 20261218
JTAG_SRCS := tests/top/jtag_server.cpp tests/top/jtag_server.vlt tests/model/tap_model.h

TOP_TESTS += top-openocd top-sigrok

# Same simulation options as the unit tests (assertions, random initial
# state), with a C++ main. The .vlt file makes tap_state readable, nothing
# writable.
$(JTAG_BIN): $(RTL_FILES) $(CHK_FILES) $(DEFS) $(JTAG_SRCS)
	@mkdir -p $(JTAG_BUILD)
	verilator --cc --exe --build --timing --assert -j 2 -Irtl --top-module vox_scan \
		--x-initial unique --x-assign unique -Wno-lint -Wno-style \
		-CFLAGS -O2 -CFLAGS -I$(CURDIR)/tests/model -Mdir $(JTAG_BUILD) -o jtag_server \
		tests/top/jtag_server.vlt $(RTL_FILES) $(CHK_FILES) $(CURDIR)/tests/top/jtag_server.cpp \
		> $(JTAG_BUILD)/build.log 2>&1 || { tail -n 40 $(JTAG_BUILD)/build.log; exit 1; }

.PHONY: top-openocd top-sigrok
top-openocd: $(JTAG_BIN)
	@status=0; for seed in $(JTAG_SEEDS); do \
		tests/top/openocd_test.sh $(JTAG_BIN) tests/cases/openocd_vox_scan.cfg \
			$(JTAG_BUILD)/openocd/seed_$$seed $$seed || status=1; \
	done; exit $$status

top-sigrok: $(JTAG_BIN)
	@status=0; for seed in $(JTAG_SEEDS); do \
		tests/top/sigrok_test.sh $(JTAG_BIN) tests/cases/sigrok_sequence.txt \
			$(JTAG_BUILD)/sigrok/seed_$$seed $$seed || status=1; \
	done; exit $$status
