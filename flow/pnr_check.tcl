# Routing completeness of a routed ODB (OpenROAD): every signal net with two
# or more pins must have a detailed-route wire. Env: VOX_ODB. Prints one
# ROUTE line a figure and the first unrouted nets by name.
read_db $::env(VOX_ODB)
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    if {$unrouted_nets <= 10} {
      puts "ROUTE unrouted_net=[$net getName]"
    }
  }
}
puts "ROUTE signal_nets=$signal_nets unrouted_nets=$unrouted_nets"
puts "ROUTE design_is_routed=[design_is_routed]"
exit
