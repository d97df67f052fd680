# Elaboration check of the synthesizable design (rtl/vox_scan.f).
read_slang -f rtl/vox_scan.f --top vox_scan
hierarchy -check -top vox_scan
proc
flatten
opt_clean
# Latches of any kind are unintended in this design.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
# Undriven nets, multiple drivers and combinational loops are errors.
check -assert
