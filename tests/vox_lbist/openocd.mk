# vox_lbist top-level OpenOCD test: after the power-on self-test (AUTO_START,
# done and pass checked by the C++ harness), OpenOCD connects over
# remote_bitbang on a Unix socket to vox_lbist's external TAP pins and must
# find one TAP with the spec's 5-bit IR and IDCODE 0x1b5ca0c3. Default
# parameters only; fixed seeds of the random initial state.
LBIST_OCD_BUILD := $(BUILD)/lbist_openocd
LBIST_OCD_BIN := $(LBIST_OCD_BUILD)/lbist_jtag_server
LBIST_OCD_SEEDS := 1 2 20261219
LBIST_OCD_IDCODE := 0x1b5ca0c3
LBIST_OCD_IR_LEN := 5
LBIST_OCD_SRCS := $(sort $(filter-out +incdir+%,$(shell cat rtl/vox_lbist.f)) \
	$(shell cat rtl/vox_lbist_checkers.f) \
	$(filter-out +incdir+%,$(shell cat rtl/vox_scan.f)) $(shell cat rtl/vox_scan_checkers.f) \
	tests/vox_lbist/top/lbist_openocd_top.sv)

VOX_LBIST_TOP_TESTS += top-lbist-openocd

# Same simulation options as the other top-level tests, with a C++ main; the
# .vlt file makes the target's TAP state readable, nothing writable.
$(LBIST_OCD_BIN): $(LBIST_OCD_SRCS) $(wildcard rtl/*.vh) tests/vox_lbist/openocd/lbist_jtag_server.cpp \
		tests/vox_lbist/openocd/lbist_openocd.vlt tests/model/tap_model.h
	@mkdir -p $(@D)
	verilator --cc --exe --build --timing --assert -j 2 -Irtl --top-module lbist_openocd_top \
		--x-initial unique --x-assign unique -Wno-lint -Wno-style \
		-CFLAGS -O2 -CFLAGS -I$(CURDIR)/tests/model \
		-Mdir $(@D) -o lbist_jtag_server \
		tests/vox_lbist/openocd/lbist_openocd.vlt $(LBIST_OCD_SRCS) \
		$(CURDIR)/tests/vox_lbist/openocd/lbist_jtag_server.cpp \
		> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

.PHONY: top-lbist-openocd
top-lbist-openocd: $(LBIST_OCD_BIN)
	@status=0; for seed in $(LBIST_OCD_SEEDS); do \
		tests/vox_lbist/openocd/openocd_lbist_test.sh $(LBIST_OCD_BIN) \
			tests/cases/openocd_vox_lbist.cfg $(LBIST_OCD_BUILD)/openocd/seed_$$seed $$seed \
			$(LBIST_OCD_IDCODE) $(LBIST_OCD_IR_LEN) || status=1; \
	done; exit $$status
