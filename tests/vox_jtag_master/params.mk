# vox_jtag_master's elaboration check of ERR_EVT_TYPE (doc/vox_jtag_master.rst,
# Parameters): 0 and 5 .. 7 must stop Verilator's elaboration on the module
# named after the rule; 1, 4, 8 and 15 must elaborate.
JTAG_MASTER_PARAM_RTL := $(filter-out +incdir+%,$(shell cat rtl/vox_jtag_master.f))
JTAG_MASTER_PARAM_RULE := vox_jtag_master_param_error_err_evt_type_must_not_be_0_or_5_to_7

.PHONY: top-jtag_master_params
top-jtag_master_params:
	@mkdir -p $(BUILD)/jtag_master_params
	@bad=0; \
	for value in 0 5 6 7; do \
	  log=$(BUILD)/jtag_master_params/err_evt_type_$$value.log; \
	  if verilator --lint-only -Irtl --top-module vox_jtag_master -GERR_EVT_TYPE="4'd$$value" \
	      $(JTAG_MASTER_PARAM_RTL) > $$log 2>&1; then \
	    echo "FAIL ERR_EVT_TYPE=$$value elaborated"; bad=1; \
	  elif ! grep -q $(JTAG_MASTER_PARAM_RULE) $$log; then \
	    echo "FAIL ERR_EVT_TYPE=$$value stopped without naming the rule (log: $$log)"; bad=1; \
	  fi; \
	done; \
	for value in 1 4 8 15; do \
	  log=$(BUILD)/jtag_master_params/err_evt_type_$$value.log; \
	  verilator --lint-only -Irtl --top-module vox_jtag_master -GERR_EVT_TYPE="4'd$$value" \
	    $(JTAG_MASTER_PARAM_RTL) > $$log 2>&1 || { echo "FAIL ERR_EVT_TYPE=$$value did not elaborate (log: $$log)"; bad=1; }; \
	done; \
	[ $$bad -eq 0 ] && echo "PASS top-jtag_master_params"; exit $$bad
VOX_JTAG_MASTER_TOP_TESTS += top-jtag_master_params
