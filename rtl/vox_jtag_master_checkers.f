rtl/checkers/vox_jtag_master_chk.sv
