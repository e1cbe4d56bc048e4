# Caroni-LDPC block constraints

# Clock, 600 MHz in picoseconds
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]

# Clock tree insertion delay
# Ports are timed against a virtual clock that carries the tree delay,
# because the neighbouring flop that drives or samples a port hangs on the
# same tree. Without it every input gets a chain of hold buffers once the
# tree is built. The real clock carries the same latency while it is ideal, so
# ports and flops stay aligned before clock tree synthesis. Once the tree is
# built, the layout flow replaces the port clock's latency with the block's
# own insertion delays (syn/cts_port_latency.tcl).
set tree_latency 350
set_clock_latency $tree_latency [get_clocks clk]
create_clock -name clk_io -period $clock_period
set_clock_latency $tree_latency [get_clocks clk_io]

# Port budget
# Every block port is driven or sampled by a flop in a neighbouring unit, so
# each side gets 30 percent of the period and the wire between keeps the rest.
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 0

set clock_ports [get_ports clk]
set reset_ports [get_ports -quiet rst_n]
set data_inputs [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock clk_io $data_inputs
set_input_delay -min $input_delay_min -clock clk_io $data_inputs
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset
# The top level sees rst_n straight from the pad and releases it through its
# own synchronizer, so the port is a false path there. Every other block
# receives the synchronized reset, which is timed as recovery and removal
# with the same budget as a data input.
if {[llength $reset_ports] > 0} {
  if {[current_design] eq "crn_top"} {
    set_false_path -from $reset_ports
  } else {
    set_input_delay -max $input_delay_max -clock clk_io $reset_ports
    set_input_delay -min $input_delay_min -clock clk_io $reset_ports
  }
}
