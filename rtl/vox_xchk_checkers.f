rtl/checkers/vox_xchk_skew_line_chk.sv
rtl/checkers/vox_xchk_compare_chk.sv
rtl/checkers/vox_xchk_bucket_chk.sv
rtl/checkers/vox_xchk_selftest_chk.sv
rtl/checkers/vox_cfg_front_chk.sv
rtl/checkers/vox_xchk_cfg_ctrl_chk.sv
rtl/checkers/vox_evt_arb_chk.sv
rtl/checkers/vox_xchk_chk.sv
rtl/checkers/vox_xchk_props_chk.sv
rtl/checkers/vox_xchk_cover.sv
