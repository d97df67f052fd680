# vox_xchk_compare with every input free (the injection mask too, so more
# than one pin may be injected), at 3 pins with a nonzero reset safe set and
# at 1 pin. Paths are relative to the repository root; the count guards
# against a property left out.
[tasks]
n3
n1

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang vox_xchk_pin_compare.v vox_xchk_compare.v xchk_compare_props.sv --top vox_xchk_compare -G N_PINS=3 -G RESET_SAFE_O=3'b101 -G RESET_SAFE_OE=3'b011
n1: read_slang vox_xchk_pin_compare.v vox_xchk_compare.v xchk_compare_props.sv --top vox_xchk_compare -G N_PINS=1
prep -top vox_xchk_compare
select -assert-count 8 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_xchk_pin_compare.v
rtl/vox_xchk_compare.v
formal/xchk_compare_props.sv
