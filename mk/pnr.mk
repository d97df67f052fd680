# make pnr (outside CI): vox_scan through the stock OpenROAD flow on ASAP7 to
# a routed, checked layout (flow/pnr.sh, flow/pnr_report.py), then the two
# netlist simulations on the synthesized and on the routed netlist.
# netlist-test and netlist-reset-x run on NETLIST (default: the synthesized
# netlist, made by ORFS synthesis when missing).
PNR_WORK := $(BUILD)/orfs
PNR_RESULTS := $(PNR_WORK)/results/asap7/vox_scan/base
NETLIST ?= $(PNR_RESULTS)/1_2_yosys.v

.PHONY: pnr pnr-flow netlist-test netlist-reset-x
pnr: pnr-flow
	tests/netlist/run.sh $(PNR_RESULTS)/1_2_yosys.v trip $(BUILD)/netlist/synth
	tests/netlist/run.sh $(PNR_RESULTS)/1_2_yosys.v reset_x $(BUILD)/netlist/synth
	tests/netlist/run.sh $(PNR_RESULTS)/6_final.v trip $(BUILD)/netlist/final
	tests/netlist/run.sh $(PNR_RESULTS)/6_final.v reset_x $(BUILD)/netlist/final
	@echo "PASS pnr"

pnr-flow:
	flow/pnr.sh vox_scan $(BUILD)

$(PNR_RESULTS)/1_2_yosys.v: $(RTL_FILES) $(DEFS) flow/vox_scan_config.mk flow/keep_hierarchy_synth.tcl
	@mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp make -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/flow/vox_scan_config.mk WORK_HOME=$(abspath $(PNR_WORK)) synth \
		> $(abspath $(PNR_WORK))/synth-netlist.log 2>&1 || { tail -n 30 $(abspath $(PNR_WORK))/synth-netlist.log; exit 1; }

netlist-test: $(NETLIST)
	tests/netlist/run.sh $(NETLIST) trip $(BUILD)/netlist/test

netlist-reset-x: $(NETLIST)
	tests/netlist/run.sh $(NETLIST) reset_x $(BUILD)/netlist/reset_x
