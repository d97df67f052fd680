# vox_spi2jtag's elaboration check of RESET_TIMEOUT (doc/vox_spi2jtag.rst,
# Parameters): 1 .. 3 and 65,536 must stop Verilator's elaboration on the
# module named after the rule; 0, 4 and 65,535 must elaborate.
SPI2JTAG_PARAM_RTL := $(filter-out +incdir+%,$(shell cat rtl/vox_spi2jtag.f))
SPI2JTAG_PARAM_RULE := vox_spi2jtag_param_error_reset_timeout_must_be_0_or_4_to_65535

.PHONY: top-spi2jtag_params
top-spi2jtag_params:
	@mkdir -p $(BUILD)/spi2jtag_params
	@bad=0; \
	for value in 1 2 3 65536; do \
	  log=$(BUILD)/spi2jtag_params/reset_timeout_$$value.log; \
	  if verilator --lint-only -Irtl --top-module vox_spi2jtag -GRESET_TIMEOUT=$$value \
	      $(SPI2JTAG_PARAM_RTL) > $$log 2>&1; then \
	    echo "FAIL RESET_TIMEOUT=$$value elaborated"; bad=1; \
	  elif ! grep -q $(SPI2JTAG_PARAM_RULE) $$log; then \
	    echo "FAIL RESET_TIMEOUT=$$value stopped without naming the rule (log: $$log)"; bad=1; \
	  fi; \
	done; \
	for value in 0 4 65535; do \
	  log=$(BUILD)/spi2jtag_params/reset_timeout_$$value.log; \
	  verilator --lint-only -Irtl --top-module vox_spi2jtag -GRESET_TIMEOUT=$$value \
	    $(SPI2JTAG_PARAM_RTL) > $$log 2>&1 || { echo "FAIL RESET_TIMEOUT=$$value did not elaborate (log: $$log)"; bad=1; }; \
	done; \
	[ $$bad -eq 0 ] && echo "PASS top-spi2jtag_params"; exit $$bad
VOX_SPI2JTAG_TOP_TESTS += top-spi2jtag_params
