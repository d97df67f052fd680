# vox_xchk's checking core (skew line, compare, bucket, self-test wired as
# in the top level, formal/xchk_core_props.sv) with the channels, the active
# set and the self-test commands free, at 2 pins with SKEW 2 and at 1 pin
# with SKEW 0. Paths are relative to the repository root; the count guards
# against a property left out.
[tasks]
n2s2
n1s0

[options]
mode prove

[engines]
abc pdr

[script]
n2s2: read_slang vox_xchk_skew_line.v vox_xchk_pin_compare.v vox_xchk_compare.v vox_xchk_bucket.v vox_xchk_selftest.v xchk_core_props.sv --top xchk_core_formal -G N_PINS=2 -G SKEW=2
n1s0: read_slang vox_xchk_skew_line.v vox_xchk_pin_compare.v vox_xchk_compare.v vox_xchk_bucket.v vox_xchk_selftest.v xchk_core_props.sv --top xchk_core_formal -G N_PINS=1 -G SKEW=0
prep -top xchk_core_formal
select -assert-count 5 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_xchk_skew_line.v
rtl/vox_xchk_pin_compare.v
rtl/vox_xchk_compare.v
rtl/vox_xchk_bucket.v
rtl/vox_xchk_selftest.v
rtl/vox_xchk_defs.vh
rtl/vox_defs.vh
formal/xchk_core_props.sv
