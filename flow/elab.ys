# Elaboration check of one block, after the Makefile's read_slang and
# hierarchy -check of rtl/<block>.f.
proc
flatten
opt_clean
# Latches of any kind are unintended in this design.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
# Undriven nets, multiple drivers and combinational loops are errors.
check -assert
