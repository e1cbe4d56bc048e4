# Setup timing of a synthesized netlist

set corner $::env(CRN_CORNER)
set summary $::env(CRN_SUMMARY)
set path_count $::env(CRN_PATH_COUNT)
set unit_path_count 20000

# Load the netlist without placement, so every wire is ideal
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave reset recovery to placement
# The reset net is one unbuffered net to every flop until placement builds
# its tree, so its recovery and removal checks mean nothing here.
set sta_recovery_removal_checks_enabled 0

# Count the cells between the launching flop or port and the endpoint
proc logic_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      continue
    }
    if {[get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr levels -1
  }
  return $levels
}

# Name a register group by its instance path without indices and cell suffix
proc group_name {pin} {
  set name [get_full_name $pin]
  regsub {/[^/]+$} $name {} name
  regsub {\$_[A-Z0-9_]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# Name the unit of an endpoint by its leading chain of u_ instances, with
# the generate blocks that hold them
proc unit_name {pin} {
  set name [get_full_name $pin]
  set part {(?:g_[A-Za-z0-9_]+(?:\[[0-9]+\])?[.])?u_[A-Za-z0-9_]+}
  if {[regexp "^((?:$part\[./\])+)" $name match chain]} {
    return [string trimright $chain ./]
  }
  return top
}

# Write slack, worst paths and failing register groups
proc write_timing {stream title {by_unit 0}} {
  global corner path_count unit_path_count
  set worst [worst_slack -corner $corner -max]
  set total [total_negative_slack -corner $corner -max]
  puts $stream "$title"
  puts $stream [format "wns           %.1f ps" [expr {min($worst, 0.0)}]]
  puts $stream [format "worst slack   %.1f ps" $worst]
  puts $stream [format "tns           %.1f ps" $total]

  # Count the failing endpoints
  set violating [llength [find_timing_paths -corner $corner -path_delay max \
                              -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]

  # Keep the worst path of every start and end group among the worst endpoints
  set groups [dict create]
  foreach path_end [find_timing_paths -corner $corner -path_delay max \
                        -group_path_count 5000 -endpoint_path_count 1 -sort_by_slack] {
    set key [list [group_name [get_property $path_end startpoint]] \
                 [group_name [get_property $path_end endpoint]]]
    if {![dict exists $groups $key]} {
      dict set groups $key [list [get_property $path_end slack] [logic_levels $path_end] 1]
    } else {
      lassign [dict get $groups $key] slack levels count
      dict set groups $key [list $slack $levels [expr {$count + 1}]]
    }
  }
  puts $stream "failing endpoints $violating"
  puts $stream ""

  puts $stream "Worst paths"
  puts $stream [format "%-9s %-6s %-60s %s" slack levels startpoint endpoint]
  set listed 0
  foreach path_end [find_timing_paths -corner $corner -path_delay max \
                        -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $stream [format "%-9.1f %-6d %-60s %s" [get_property $path_end slack] \
                      [logic_levels $path_end] $start $end]
    incr listed
  }
  puts $stream ""

  # Stop on an empty list, so that a summary without paths never passes
  if {$listed == 0} {
    flush $stream
    error "no timing paths found for the section \"$title\""
  }

  # Keep the worst path ending in each unit, named by its chain of u_ instances
  set units [dict create]
  if {$by_unit} {
    foreach path_end [find_timing_paths -corner $corner -path_delay max \
                          -group_path_count $unit_path_count -endpoint_path_count 1 \
                          -sort_by_slack] {
      set unit [unit_name [get_property $path_end endpoint]]
      if {![dict exists $units $unit]} {
        dict set units $unit [list [get_property $path_end slack] [logic_levels $path_end] \
                                  [get_full_name [get_property $path_end startpoint]] \
                                  [get_full_name [get_property $path_end endpoint]]]
      }
    }
  }

  puts $stream "Worst register groups among the 5000 worst endpoints"
  puts $stream [format "%-9s %-6s %-9s %-60s %s" slack levels endpoints startpoint endpoint]
  set rows [list]
  dict for {key value} $groups {
    lappend rows [concat $value $key]
  }
  foreach row [lrange [lsort -real -index 0 $rows] 0 [expr {$path_count - 1}]] {
    lassign $row slack levels count start end
    puts $stream [format "%-9.1f %-6d %-9d %-60s %s" $slack $levels $count $start $end]
  }
  puts $stream ""

  if {$by_unit} {
    puts $stream "Worst path ending in each unit among the $unit_path_count worst endpoints"
    puts $stream [format "%-9s %-6s %-28s %-60s %s" slack levels unit startpoint endpoint]
    dict for {unit value} $units {
      lassign $value slack levels start end
      puts $stream [format "%-9.1f %-6d %-28s %-60s %s" $slack $levels $unit $start $end]
    }
    puts $stream ""
  }
  flush $stream
  return $worst
}

# Write the summary header
set stream [open $summary w]
puts $stream "design        $::env(DESIGN_NAME)"
puts $stream "parameters    $::env(CRN_TOP_PARAMS)"
puts $stream "corner        $corner (ideal clock, no wire load)"
puts $stream [format "clock period  %.0f ps" [get_property [get_clocks clk] period]]
puts $stream ""

# Time the netlist as synthesized
write_timing $stream "As synthesized" 1
report_checks -corner $corner -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -fields {slew cap fanout} -digits 1

# Time it again after slew and load repair
# Synthesis leaves nets of high fanout on small drivers, which the floorplan
# step repairs, so the repaired figures are the ones that predict placement.
repair_design
set worst [write_timing $stream "After repair_design" 1]
report_checks -corner $corner -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -fields {slew cap fanout} -digits 1
puts $stream "End of summary"
close $stream

# Write the repaired block as a model for the hierarchical top level
if {[info exists ::env(CRN_MODEL_DIR)] && $::env(CRN_MODEL_DIR) ne ""} {
  source [file join [file dirname [info script]] block_model.tcl]
  write_block_model $::env(CRN_MODEL_DIR) $::env(DESIGN_NAME) $corner
}
