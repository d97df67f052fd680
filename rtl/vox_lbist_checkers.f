rtl/checkers/vox_jtag_master_chk.sv
rtl/checkers/vox_cfg_front_chk.sv
rtl/checkers/vox_evt_arb_chk.sv
rtl/checkers/vox_clk_mux_chk.sv
rtl/checkers/vox_lbist_seq_chk.sv
rtl/checkers/vox_lbist_check_chk.sv
rtl/checkers/vox_lbist_tap_sel_chk.sv
rtl/checkers/vox_lbist_rec_chk.sv
rtl/checkers/vox_lbist_cfg_ctrl_chk.sv
rtl/checkers/vox_lbist_chk.sv
