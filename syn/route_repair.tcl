# reroute the nets that the router left with violations
#
# At the register files of the scratchpad and the DMA read engine, pins level with the end of a
# macro power strap can be left with a spacing fault or a short after the last iteration. Rip up the signal nets named
# by the router's markers, route them again within their guides, and repeat a few times.

set repair_rounds 3

proc marked_nets { block } {
  set nets [dict create]
  set category [$block findMarkerCategory DRC]
  if { $category == "NULL" } {
    return {}
  }
  foreach type [$category getMarkerCategories] {
    foreach marker [$type getMarkers] {
      foreach source [$marker getSources] {
        if { [$source getTypeName] == "dbNet" && ![$source isSpecial] } {
          dict set nets [$source getName] $source
        }
      }
    }
  }
  return [dict values $nets]
}

set block [ord::get_db_block]
for { set round 1 } { $round <= $repair_rounds } { incr round } {
  set nets [marked_nets $block]
  if { [llength $nets] == 0 } {
    break
  }
  puts "route repair round $round: [llength $nets] nets"
  global_route -start_incremental
  foreach net $nets {
    set wire [$net getWire]
    if { $wire != "NULL" } {
      odb::dbWire_destroy $wire
    }
  }
  global_route -end_incremental
  detailed_route {*}$::all_args
}
