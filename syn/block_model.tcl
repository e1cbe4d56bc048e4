# Timing model and abstract of a synthesized block

# Write a block abstract with every port on the edge and the inside blocked.
# It carries only what linking and timing need, because the block is never
# placed from it.
proc write_block_lef {file_name cell_name utilization} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
  set ports [list]
  foreach bterm [$block getBTerms] {
    if {[$bterm getSigType] in {POWER GROUND}} {
      continue
    }
    lappend ports [list [$bterm getName] [$bterm getIoType]]
  }

  # Size the square from the area, and widen it until the ports fit the edge
  set pitch 0.192
  set side [expr {sqrt($area / $utilization)}]
  set side [expr {max($side, ([llength $ports] + 8) * $pitch / 4.0)}]
  set side [expr {ceil($side)}]
  set per_side [expr {int(ceil([llength $ports] / 4.0))}]

  set stream [open $file_name w]
  puts $stream "VERSION 5.8 ;"
  puts $stream "BUSBITCHARS \"\[\]\" ;"
  puts $stream "DIVIDERCHAR \"/\" ;"
  puts $stream "MACRO $cell_name"
  puts $stream "  CLASS BLOCK ;"
  puts $stream "  ORIGIN 0 0 ;"
  puts $stream "  FOREIGN $cell_name 0 0 ;"
  puts $stream [format "  SIZE %.3f BY %.3f ;" $side $side]
  set index 0
  foreach port $ports {
    lassign $port name direction
    set edge [expr {$index / $per_side}]
    set offset [expr {(($index % $per_side) + 2) * $pitch}]
    switch $edge {
      0 {set rect [list 0 $offset 0.5 [expr {$offset + 0.024}]]; set layer M4}
      1 {set rect [list [expr {$side - 0.5}] $offset $side [expr {$offset + 0.024}]]; set layer M4}
      2 {set rect [list $offset 0 [expr {$offset + 0.024}] 0.5]; set layer M5}
      default {set rect [list $offset [expr {$side - 0.5}] [expr {$offset + 0.024}] $side]; set layer M5}
    }
    puts $stream "  PIN $name"
    puts $stream "    DIRECTION $direction ;"
    puts $stream "    USE SIGNAL ;"
    puts $stream "    PORT"
    puts $stream "      LAYER $layer ;"
    puts $stream [format "        RECT %.3f %.3f %.3f %.3f ;" {*}$rect]
    puts $stream "    END"
    puts $stream "  END $name"
    incr index
  }
  puts $stream "  OBS"
  foreach layer {M1 M2 M3} {
    puts $stream "    LAYER $layer ;"
    puts $stream [format "      RECT 0 0 %.3f %.3f ;" $side $side]
  }
  puts $stream "  END"
  puts $stream "END $cell_name"
  puts $stream "END LIBRARY"
  close $stream
  return [expr {$side * $side}]
}

# Write the Liberty model with arcs from the clock pin, so that the top level
# adds its own clock latency once
proc write_block_model {dir cell_name corner} {
  set_clock_latency 0 [all_clocks]
  set_clock_latency -source 0 [all_clocks]
  write_timing_model -scene $corner -library_name ${cell_name}_model \
    -cell_name $cell_name $dir/$cell_name.lib
  write_block_lef $dir/$cell_name.lef $cell_name 0.4
}
