# Yosys hook (SYNTH_CANONICALIZE_TCL): the synchronizer wrappers keep their
# own hierarchy through synthesis, so that their flops are never merged with
# a twin chain, optimized across the boundary or retimed into logic.
# The slang front end names each elaborated instance <module>$<path>.
set listed [tee -q -s result.string select -list-mod {vox_sync_bit*} {vox_reset_sync*}]
set sync_modules [lsearch -all -inline -regexp [split $listed] {^(vox_sync_bit|vox_reset_sync)(\$.*)?$}]
if {[llength $sync_modules] == 0} {
  error "keep_sync_synth: no synchronizer module in the design"
}
foreach module $sync_modules {
  setattr -mod -set keep_hierarchy 1 $module
}
puts "keep_sync_synth: keep_hierarchy on [llength $sync_modules] synchronizer modules"
