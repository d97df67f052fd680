# Mutant c13 of vox_scan.tsv: the TAP controller with its default branch
# changed, against the original file that run_mutants.sh keeps in build/gold/.
[gold]
read_verilog -Irtl build/gold/rtl/vox_scan_tap_ctrl.v
prep -top vox_scan_tap_ctrl

[gate]
read_verilog -Irtl rtl/vox_scan_tap_ctrl.v
prep -top vox_scan_tap_ctrl

[strategy sat]
use sat
depth 10
