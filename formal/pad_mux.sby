# vox_scan_pad_mux: combinational, every input free; the default pin counts
# and the smallest legal ones. Paths are relative to the repository root;
# the count (two a pin and core_i) guards against a property left out.
[tasks]
n16
n1

[options]
mode prove

[engines]
abc pdr

[script]
n16: read_slang vox_scan_pad_mux.v pad_mux_props.sv --top vox_scan_pad_mux
n1: read_slang vox_scan_pad_mux.v pad_mux_props.sv --top vox_scan_pad_mux -G N_BIDIR=1 -G N_IN=0
prep -top vox_scan_pad_mux
n16: select -assert-count 33 t:$check r:FLAVOR=assert %i
n1: select -assert-count 3 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_scan_pad_mux.v
formal/pad_mux_props.sv
