# Port clock latency from the built clock tree, then timing repair

# The flops that drive and sample a block's ports in the neighbouring units
# hang on the same tree, so once the tree is built the virtual port clock
# takes this block's own insertion delay: the middle between the fast corner's
# earliest and the slow corner's latest, because inputs are most at risk of
# hold at the slow corner and outputs at the fast one. One value serves both
# checks, since a hold check takes the capture clock's late latency and an
# output's capture clock is the port clock. A fixed latency would leave every
# output of a block with a short tree, or every input of a block with a long
# one, in need of hold buffers.
proc tree_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $corner
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line match earliest latest]} {
      return [list $earliest $latest]
    }
  }
  error "no clock latency for corner $corner in the report of the built tree"
}

lassign [tree_latency WC] slow_earliest slow_latest
lassign [tree_latency BC] fast_earliest fast_latest
set port_latency [expr {($fast_earliest + $slow_latest) / 2.0}]
set_clock_latency $port_latency [get_clocks clk_io]
puts [format "Port clock latency %.1f ps" $port_latency]
puts [format "Tree %.1f to %.1f ps at WC, %.1f to %.1f ps at BC" $slow_earliest $slow_latest \
        $fast_earliest $fast_latest]

# Repair against the new port latency, as the flow would after the tree
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
