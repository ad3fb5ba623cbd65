# Port timing of a unit, for the budget of the unit on the
# other side of each port.
set unit $::env(UNIT)
set results $::env(RESULTS_DIR)

source [file join [file dirname [info script]] corners.tcl]
# The synthesized netlist has ideal clocks and no wires, so its figures are
# only an estimate for a unit that has no layout yet
if {$::env(PNR_STAGE) eq "synth"} {
  read_verilog $results/1_2_yosys.v
  link_design $unit
  read_sdc $results/1_synth.sdc
} else {
  read_verilog $results/6_final.v
  link_design $unit
  read_sdc $results/6_final.sdc
  read_spef $results/6_final.spef
}

set period [get_property [get_clocks clk] period]

# Arrivals count from the edge at the unit's reference register, so a routed
# unit is charged only for the skew of its own tree
set port_latency 0
set output_path [lindex [find_timing_paths -path_delay max -corner WC -to [all_outputs]] 0]
if {$output_path ne ""} {
  set port_latency [sta::format_time [$output_path target_clk_delay] 3]
}

proc bus_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {}
}

# Arrival at the first and the last point of a path, in picoseconds
proc start_arrival {path_end} {
  get_property [lindex [get_property $path_end points] 0] arrival
}

proc end_arrival {path_end} {
  get_property [lindex [get_property $path_end points] end] arrival
}

# OUTPUTS
# The latest arrival is the input delay the receiving unit can take. A bus
# whose worst path starts at an input port is a through path of this unit.
# After CTS the earliest arrival at the fast corner counts from the unit's
# reference register, as the minimum port delays do, and the receiving unit
# takes the input hold figure of the SDC from that edge.
foreach port [all_outputs] {
  set early_end [lindex [find_timing_paths -path_delay min -corner BC -to $port] 0]
  if {$::env(PNR_STAGE) ne "synth" && $early_end ne ""} {
    set name [bus_name $port]
    set earliest [expr {[end_arrival $early_end] - [sta::format_time [$early_end target_clk_delay] 3]}]
    if {![info exists output_earliest($name)] || $earliest < $output_earliest($name)} {
      set output_earliest($name) $earliest
    }
  }

  set path_end [lindex [find_timing_paths -path_delay max -corner WC -to $port] 0]
  if {$path_end eq ""} {
    continue
  }
  set name [bus_name $port]
  set arrival [expr {[end_arrival $path_end] - $port_latency}]
  if {![info exists output_arrival($name)] || $arrival > $output_arrival($name)} {
    set output_arrival($name) $arrival
    set output_start($name) [get_full_name [get_property $path_end startpoint]]
  }
}

puts "output                                    latest arrival (ps)  earliest at BC (ps)  worst path from"
foreach name [lsort [array names output_arrival]] {
  set earliest [expr {[info exists output_earliest($name)] ? [format %.1f $output_earliest($name)] : "-"}]
  puts [format "%-40s  %19.1f  %19s  %s" $name $output_arrival($name) $earliest $output_start($name)]
}

# INPUTS
# The latest arrival that still meets the flops is the input delay plus the
# worst slack into registers, and the period less that arrival is the output
# delay the driving unit can take. Paths on to outputs are listed apart,
# because they depend on the budget of the next unit.
set flops [all_registers -data_pins]
foreach port [all_inputs -no_clocks] {
  set name [bus_name $port]
  set path_end [lindex [find_timing_paths -path_delay max -corner WC -from $port -to $flops] 0]
  if {$path_end ne ""} {
    set latest [expr {[start_arrival $path_end] + [get_property $path_end slack] - $port_latency}]
    if {![info exists input_latest($name)] || $latest < $input_latest($name)} {
      set input_latest($name) $latest
    }
  }
  if {[llength [find_timing_paths -path_delay max -corner WC -from $port -to [all_outputs]]] > 0} {
    set input_through($name) 1
  }
  set input_seen($name) 1
}

puts ""
puts "input                                     latest arrival (ps)  driver output delay (ps)  through"
foreach name [lsort [array names input_seen]] {
  set through [expr {[info exists input_through($name)] ? "yes" : "no"}]
  if {[info exists input_latest($name)]} {
    puts [format "%-40s  %19.1f  %24.1f  %s" $name $input_latest($name) \
              [expr {$period - $input_latest($name)}] $through]
  } else {
    puts [format "%-40s  %19s  %24s  %s" $name "no flop" "" $through]
  }
}
