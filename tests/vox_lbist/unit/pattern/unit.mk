# vox_lbist pattern generator against the specification's pattern table at
# N_BIDIR 1, 2, 6, 14, 16, 20 and 256 (every pattern number of each set).
UNITS += lbist_pattern
VOX_LBIST_UNITS += lbist_pattern
lbist_pattern_SRCS := rtl/vox_lbist_pattern.v tests/vox_lbist/unit/pattern/tb_lbist_pattern.sv
lbist_pattern_TOP := tb_lbist_pattern
lbist_pattern_SEEDS := 1 2 20261219
$(BUILD)/unit/lbist_pattern/Vtb_lbist_pattern: rtl/vox_lbist_defs.vh rtl/vox_defs.vh
