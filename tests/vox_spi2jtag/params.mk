# vox_spi2jtag's elaboration check of RESET_TIMEOUT (doc/vox_spi2jtag.rst,
# Parameters): 1 .. 3 and 65,536 must stop Verilator's elaboration on the
# module named after the rule; 0, 4 and 65,535 must elaborate
# (mk/elab_param_check.mk).
.PHONY: top-spi2jtag_params
top-spi2jtag_params:
	$(call elab_param_check,top-spi2jtag_params,vox_spi2jtag,rtl/vox_spi2jtag.f,RESET_TIMEOUT,,vox_spi2jtag_param_error_reset_timeout_must_be_0_or_4_to_65535,1 2 3 65536,0 4 65535)
VOX_SPI2JTAG_TOP_TESTS += top-spi2jtag_params
