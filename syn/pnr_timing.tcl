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

# Write the summary
set stream [open $::env(CRN_SUMMARY) w]
puts $stream "design        $::env(DESIGN_NAME)"
puts $stream "parameters    $::env(CRN_TOP_PARAMS)"
puts $stream "instances     [llength [get_cells *]]"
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
