# vox_jtag_master's elaboration check of ERR_EVT_TYPE (doc/vox_jtag_master.rst,
# Parameters): 0 and 5 .. 7 must stop Verilator's elaboration on the module
# named after the rule; 1, 4, 8 and 15 must elaborate (mk/elab_param_check.mk).
.PHONY: top-jtag_master_params
top-jtag_master_params:
	$(call elab_param_check,top-jtag_master_params,vox_jtag_master,rtl/vox_jtag_master.f,ERR_EVT_TYPE,4'd,vox_jtag_master_param_error_err_evt_type_must_not_be_0_or_5_to_7,0 5 6 7,1 4 8 15)
VOX_JTAG_MASTER_TOP_TESTS += top-jtag_master_params
