# Yosys hook (SYNTH_CANONICALIZE_TCL): the modules named in VOX_KEEP_MODULES
# keep their own hierarchy through synthesis: synchronizer wrappers, so that
# their flops are never merged with a twin chain, optimized across the
# boundary or retimed into logic, and self-tested comparators, so that the
# gates a self-test exercises are the gates that judge. Every name must match.
# The slang front end names each elaborated instance <module>$<path>.
if {![info exists ::env(VOX_KEEP_MODULES)] || [llength $::env(VOX_KEEP_MODULES)] == 0} {
  error "keep_hierarchy_synth: VOX_KEEP_MODULES is not set"
}
set kept 0
foreach base $::env(VOX_KEEP_MODULES) {
  set listed [tee -q -s result.string select -list-mod "${base}*"]
  set modules [lsearch -all -inline -regexp [split $listed] "^${base}(\\\$.*)?\$"]
  if {[llength $modules] == 0} {
    error "keep_hierarchy_synth: no module $base in the design"
  }
  foreach module $modules {
    setattr -mod -set keep_hierarchy 1 $module
    incr kept
  }
}
puts "keep_hierarchy_synth: keep_hierarchy on $kept modules ($::env(VOX_KEEP_MODULES))"
