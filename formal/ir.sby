# vox_scan_ir: multiclock model, tck (both edges) and trst_n free inputs; the
# TAP decodes, tdi and guard_tripped free too. The default IR length and the
# unit test's other two. Paths are relative to the repository root; the
# count guards against a property left out.
[tasks]
len5
len3
len8

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
len5: read_slang vox_sync_bit.v vox_scan_ir.v ir_props.sv --top vox_scan_ir
len3: read_slang vox_sync_bit.v vox_scan_ir.v ir_props.sv --top vox_scan_ir -G IR_LEN=3 -G IDCODE_OP=3'b001 -G SAMPLE_OP=3'b010 -G EXTEST_OP=3'b110
len8: read_slang vox_sync_bit.v vox_scan_ir.v ir_props.sv --top vox_scan_ir -G IR_LEN=8 -G IDCODE_OP=8'hA5 -G SAMPLE_OP=8'h3C -G EXTEST_OP=8'h81
prep -top vox_scan_ir
select -assert-count 5 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_sync_bit.v
rtl/vox_scan_ir.v
rtl/vox_scan_defs.vh
rtl/vox_defs.vh
formal/ir_props.sv
