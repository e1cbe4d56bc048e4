# Routed timing of one block at both corners

set stage 5_route
if {[info exists ::env(CRN_STAGE)]} {
  set stage $::env(CRN_STAGE)
}
source $::env(SCRIPTS_DIR)/load.tcl
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]

# Extract the routed parasitics, or estimate them before detailed routing
if {$stage eq "5_route"} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(RESULTS_DIR)/$stage.spef
  read_spef $::env(RESULTS_DIR)/$stage.spef
} else {
  estimate_parasitics -global_routing
}

# Count signal nets with pins but no routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Count logic cells and their area, leaving out fill, tap and macro cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && ![$master isEndCap] &&
            ![string match -nocase "*TAPCELL*" [$master getName]] &&
            ![string match -nocase "*DECAP*" [$master getName]] &&
            ![string match -nocase "*FILL*" [$master getName]]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]

# Write the summary
set stream [open $::env(CRN_SUMMARY) w]
puts $stream "design        $::env(DESIGN_NAME)"
puts $stream "parameters    $::env(CRN_TOP_PARAMS)"
puts $stream "cells         $cells"
puts $stream "macros        $macros"
puts $stream [format "cell area     %.1f um2" $cell_area]
puts $stream [format "macro area    %.1f um2" $macro_area]
puts $stream [format "core area     %.1f um2" $core_area]
puts $stream [format "utilization   %.1f %%" $utilization]
puts $stream "unrouted nets $unrouted"
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  set setup_total [total_negative_slack -corner $corner -max]
  set hold_total [total_negative_slack -corner $corner -min]
  puts $stream [format "setup %s %.1f ps, tns %.1f ps" $corner $setup $setup_total]
  puts $stream [format "hold %s %.1f ps, tns %.1f ps" $corner $hold $hold_total]
}
close $stream

# Report the worst paths in full
foreach corner $::env(CORNERS) {
  puts "Corner $corner"
  report_checks -corner $corner -path_delay max -group_path_count 5 -digits 1
  report_checks -corner $corner -path_delay min -group_path_count 5 -digits 1
}
