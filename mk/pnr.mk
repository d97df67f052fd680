# make pnr (outside CI): each block through the stock OpenROAD flow on ASAP7
# to a routed, checked layout (flow/pnr.sh, flow/pnr_report.py), then its
# netlist simulations on the synthesized and on the routed netlist
# (tests/netlist/run.sh). pnr-<block> builds in $(BUILD)/pnr/<block> alone,
# so blocks can run in parallel.
# netlist-test-<block> and netlist-reset-x-<block> run on NETLIST (default:
# the block's synthesized netlist, made by ORFS synthesis when missing);
# netlist-test and netlist-reset-x are vox_scan's.
PNR_BLOCKS := vox_scan vox_fmon vox_xchk
pnr_work = $(BUILD)/pnr/$(1)/orfs
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base

.PHONY: pnr netlist-test netlist-reset-x
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	@echo "PASS pnr"
netlist-test: netlist-test-vox_scan
netlist-reset-x: netlist-reset-x-vox_scan

define PNR_RULES
.PHONY: pnr-$(1) pnr-flow-$(1) netlist-test-$(1) netlist-reset-x-$(1)
pnr-$(1): pnr-flow-$(1)
	tests/netlist/run.sh $(1) $(call pnr_results,$(1))/1_2_yosys.v test $(BUILD)/pnr/$(1)/netlist/synth
	tests/netlist/run.sh $(1) $(call pnr_results,$(1))/1_2_yosys.v reset_x $(BUILD)/pnr/$(1)/netlist/synth
	tests/netlist/run.sh $(1) $(call pnr_results,$(1))/6_final.v test $(BUILD)/pnr/$(1)/netlist/final
	tests/netlist/run.sh $(1) $(call pnr_results,$(1))/6_final.v reset_x $(BUILD)/pnr/$(1)/netlist/final
	@echo "PASS pnr-$(1)"

pnr-flow-$(1):
	flow/pnr.sh $(1) $(BUILD)/pnr/$(1)

$(call pnr_results,$(1))/1_2_yosys.v: $(filter-out +incdir+%,$(shell cat rtl/$(1).f)) $(wildcard rtl/*.vh) \
		flow/$(1)_config.mk flow/keep_hierarchy_synth.tcl
	@mkdir -p $(call pnr_work,$(1))
	cd $(call pnr_work,$(1)) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp make -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/flow/$(1)_config.mk WORK_HOME=$(abspath $(call pnr_work,$(1))) synth \
		> $(abspath $(call pnr_work,$(1)))/synth-netlist.log 2>&1 \
		|| { tail -n 30 $(abspath $(call pnr_work,$(1)))/synth-netlist.log; exit 1; }

netlist-test-$(1): $$(or $$(NETLIST),$(call pnr_results,$(1))/1_2_yosys.v)
	tests/netlist/run.sh $(1) $$< test $(BUILD)/netlist/$(1)/test

netlist-reset-x-$(1): $$(or $$(NETLIST),$(call pnr_results,$(1))/1_2_yosys.v)
	tests/netlist/run.sh $(1) $$< reset_x $(BUILD)/netlist/$(1)/reset_x
endef
$(foreach block,$(PNR_BLOCKS),$(eval $(call PNR_RULES,$(block))))
