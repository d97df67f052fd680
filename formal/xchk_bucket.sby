# vox_xchk_bucket with its stage-1 inputs, the check mask, the self-test
# failure and the sink free, and the active set under the commit rule
# (W >= 1, L >= W, level L - W), at 3 pins. Paths are relative to the
# repository root; the count guards against a property left out.
[tasks]
n3

[options]
mode prove

[engines]
abc pdr

[script]
read_slang vox_xchk_bucket.v xchk_bucket_props.sv --top vox_xchk_bucket -G N_PINS=3
prep -top vox_xchk_bucket
select -assert-count 7 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_xchk_bucket.v
rtl/vox_xchk_defs.vh
rtl/vox_defs.vh
formal/xchk_bucket_props.sv
