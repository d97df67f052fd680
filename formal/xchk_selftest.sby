# vox_xchk_selftest with the commands, the sweep period (0 or >= 7, as the
# active set holds it), the flags and the sink free, at 3 pins and at 1 pin.
# Paths are relative to the repository root; the count guards against a
# property left out.
[tasks]
n3
n1

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang vox_xchk_selftest.v xchk_selftest_props.sv --top vox_xchk_selftest -G N_PINS=3
n1: read_slang vox_xchk_selftest.v xchk_selftest_props.sv --top vox_xchk_selftest -G N_PINS=1
prep -top vox_xchk_selftest
select -assert-count 6 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_xchk_selftest.v
rtl/vox_xchk_defs.vh
rtl/vox_defs.vh
formal/xchk_selftest_props.sv
