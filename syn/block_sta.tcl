fconfigure stdout -buffering line
set stage $::env(BLOCK_STAGE)
set units $::env(BLOCK_UNITS)

if {$stage ni {final mixed synth}} {
  error "BLOCK_STAGE is $stage, not final, mixed or synth"
}

# INPUTS
# Every unit must have a result, so a unit that is not laid out fails the run
# instead of leaving its paths out. The mixed stage takes a unit's layout
# where it has one and its make pnr-synth netlist elsewhere.
set missing {}
set routed {}
foreach unit $units {
  set results $::env(PNR_ROOT)/$unit/results/asap7/$unit/base
  if {$stage eq "final" || ($stage eq "mixed" && [file exists $results/6_final.v])} {
    set inputs($unit) [list $results/6_final.v $results/6_final.spef $results/6_final.sdc]
    lappend routed $unit
  } else {
    set inputs($unit) [list $results/1_2_yosys.v]
  }
  set absent [lmap file $inputs($unit) {expr {[file exists $file] ? [continue] : [file tail $file]}}]
  if {[llength $absent] > 0} {
    lappend missing "$unit: no [join $absent " or "] in $results"
  }
}
if {![file exists $::env(GLUE)]} {
  lappend missing "glue: no $::env(GLUE)"
}
if {[llength $missing] > 0} {
  puts "FAIL missing inputs"
  puts "  [join $missing "\n  "]"
  exit 1
}

# A layout records the commit it was run from, which shows a unit laid out
# from older RTL or budgets than its neighbours
foreach unit $units {
  if {$unit in $routed} {
    set record $::env(PNR_ROOT)/$unit/commit.txt
    if {[file exists $record]} {
      set channel [open $record]
      puts "$unit laid out at [join [split [string trim [read $channel]] "\n"] ", "]"
      close $channel
    } else {
      puts "$unit laid out at an unrecorded commit"
    }
  } else {
    puts "$unit synthesized only"
  }
}

# LIBRARIES
source [file join [file dirname [info script]] corners.tcl]

# NETLISTS
# OpenSTA only warns of a port, pin or net name that it cannot match, which
# leaves the pin unconnected or the net without parasitics, so a warning of the
# link or of a SPEF read fails the run
proc without_warnings {what command} {
  sta::redirect_string_begin
  set status [catch {uplevel 1 $command} message]
  set text [sta::redirect_string_end]
  if {$status} {
    error "$what: $message"
  }
  set warnings [lsearch -all -inline [split $text "\n"] "Warning*"]
  if {[llength $warnings] > 0} {
    puts "FAIL $what: OpenSTA warned [llength $warnings] times"
    puts "  [join [lrange $warnings 0 9] "\n  "]"
    exit 1
  }
}

foreach unit $units {
  read_verilog [lindex $inputs($unit) 0]
}
read_verilog $::env(GLUE)
without_warnings "linking the glue with the unit netlists" {link_design gs_subsystem}

# Each unit instance must hold its netlist and see every input driven
proc driven {net} {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] in {output bidirect}} {
      return 1
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] in {input bidirect}} {
      return 1
    }
  }
  return 0
}

foreach unit $units {
  set instances [get_cells -quiet -filter "ref_name == $unit" *]
  if {[llength $instances] == 0} {
    error "the glue has no instance of $unit"
  }
  foreach instance $instances {
    set name [get_full_name $instance]
    if {[llength [get_cells -quiet $name/*]] == 0} {
      error "$name ($unit) is empty after linking"
    }
    foreach pin [get_pins -quiet $name/*] {
      if {[get_property $pin direction] ne "input"} {
        continue
      }
      set net [$pin net]
      if {$net eq "NULL" || ![driven $net]} {
        error "input [get_full_name $pin] has no driver in the glue"
      }
    }
    set unit_of($name) $unit
  }
}

# PARASITICS
# Every net inside a routed instance must have parasitics after the reads.
# OpenSTA finds none for a net that leaves the instance, so the unit's own wire
# between its port buffer and its port is dropped with the wires of the glue.
set routed_names [lsort [lmap name [array names unit_of] {expr {$unit_of($name) in $routed ? $name : [continue]}}]]
foreach name $routed_names {
  without_warnings "parasitics of $name ($unit_of($name))" {read_spef -path $name [lindex $inputs($unit_of($name)) 1]}
}
if {[llength $routed_names] > 0} {
  sta::redirect_string_begin
  report_parasitic_annotation -report_unannotated
  set unannotated [lrange [split [sta::redirect_string_end] "\n"] 1 end]
}
foreach name $routed_names {
  set bare {}
  foreach line [lsearch -all -inline -glob $unannotated " $name/*"] {
    set pin [get_pins -quiet [string trim $line]]
    if {[llength $pin] != 1} {
      error "no pin [string trim $line] of the parasitic annotation report"
    }
    set net [$pin net]
    if {$net ne "NULL" && [llength [get_pins -quiet -of_objects $net]] > 1} {
      lappend bare [string trim $line]
    }
  }
  if {[llength $bare] > 0} {
    puts "FAIL parasitics of $name ($unit_of($name)): [llength $bare] drivers without parasitics"
    puts "  [join [lrange $bare 0 9] "\n  "]"
    exit 1
  }
}

# CONSTRAINTS
# The SDC of gs_subsystem applies, so only its clock and top-level port
# budgets take effect
read_sdc $::env(SDC)
if {$stage ne "final"} {
  # A synthesized unit has no reset buffer tree, so the reset is left out and
  # only the data paths are timed, as in make synth
  set_false_path -from [get_ports rst_ni] -comment "reset trees are built at placement"
}
if {$stage ne "synth"} {
  set_propagated_clock [get_clocks clk]
}

# CLOCK BALANCE
# The top-level tree is taken as balanced per corner. At each corner the clock
# input of every unit instance is delayed so that its reference register (the
# -reference_pin of its routed SDC, from which its port delays count)
# sees the edge when the latest reference register does, and the delay takes
# the place of the wire from the unit's clock port to its first clock buffer.
# The flag registers of the glue are not laid out and sit on that balanced
# edge. A synthesized unit of the mixed stage has no tree, and annotating each
# of its flops would take hours, so that stage balances at the root instead.
# Each routed unit is then pulled back by its own insertion delay.
proc reference_pins {sdc_file} {
  set channel [open $sdc_file]
  set text [read $channel]
  close $channel
  set pins {}
  foreach {match braced bare} [regexp -all -inline {\-reference_pin \[get_pins (?:\{([^\}]*)\}|([^\]\s]+))\]} $text] {
    lappend pins [expr {$braced ne "" ? $braced : $bare}]
  }
  return [lsort -unique $pins]
}

proc clock_loads {net} {
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "input"} {
      continue
    }
    if {[get_property $pin is_hierarchical]} {
      set inner [get_nets -quiet [get_full_name $pin]]
      if {[llength $inner] != 1} {
        error "no net inside [get_full_name $pin]"
      }
      lappend loads {*}[clock_loads $inner]
    } else {
      lappend loads $pin
    }
  }
  return $loads
}

# Clock arrival at a register at one corner, in picoseconds
proc clock_arrival {pin corner} {
  set path_end [lindex [find_timing_paths -path_delay max -corner $corner -to [get_cells -of_objects $pin]] 0]
  if {$path_end eq ""} {
    error "no timed path into the register of [get_full_name $pin] at $corner"
  }
  sta::format_time [$path_end target_clk_delay] 3
}

if {$stage ne "synth"} {
  set clock_port [get_ports clk_i]
  foreach pin [clock_loads [get_nets [get_full_name $clock_port]]] {
    set top [lindex [split [get_full_name $pin] /] 0]
    lappend clock_loads_of([expr {[info exists unit_of($top)] ? $top : "glue"}]) $pin
  }

  foreach name [lsort [array names unit_of]] {
    set unit $unit_of($name)
    if {![info exists clock_loads_of($name)]} {
      error "$name ($unit) has no clock load"
    }
    if {$unit ni $routed} {
      set reference($name) [lindex $clock_loads_of($name) 0]
      continue
    }
    set pins [reference_pins [lindex $inputs($unit) 2]]
    if {[llength $pins] == 0} {
      error "$unit: no -reference_pin in [lindex $inputs($unit) 2]"
    }
    if {[llength $pins] > 1} {
      error "$unit: [llength $pins] reference pins in [lindex $inputs($unit) 2], where its port delays need one"
    }
    set reference($name) [get_pins -quiet $name/[lindex $pins 0]]
    if {[llength $reference($name)] != 1} {
      error "$unit: no reference pin [lindex $pins 0] in $name"
    }
  }

  foreach corner {WC BC} {
    foreach name $routed_names {
      set_assigned_delay -net -scene $corner -from $clock_port -to $clock_loads_of($name) 0
    }
  }
  foreach corner {WC BC} {
    set edge($corner) 0
    foreach name [array names unit_of] {
      set tree($name,$corner) [clock_arrival $reference($name) $corner]
      if {$stage eq "final"} {
        set edge($corner) [expr {max($edge($corner), $tree($name,$corner))}]
      }
    }
  }
  foreach corner {WC BC} {
    foreach name $routed_names {
      set added($name,$corner) [expr {$edge($corner) - $tree($name,$corner)}]
      set_assigned_delay -net -scene $corner -from $clock_port -to $clock_loads_of($name) $added($name,$corner)
    }
    if {[info exists clock_loads_of(glue)]} {
      set_assigned_delay -net -scene $corner -from $clock_port -to $clock_loads_of(glue) $edge($corner)
    }
  }
  proc check_edge {pin corner edge} {
    set arrival [clock_arrival $pin $corner]
    if {abs($arrival - $edge) > 0.05} {
      error "[get_full_name $pin] sees the edge at $arrival ps at $corner after the balance, not at $edge ps"
    }
  }

  puts "\nCLOCK BALANCE"
  puts [format "%-24s %-14s %8s %8s %8s %8s  %s" instance unit "WC tree" "WC added" "BC tree" "BC added" "reference register"]
  foreach name [lsort [array names unit_of]] {
    foreach corner {WC BC} {
      check_edge $reference($name) $corner $edge($corner)
    }
    if {$unit_of($name) in $routed} {
      puts [format "%-24s %-14s %8.1f %8.1f %8.1f %8.1f  %s" $name $unit_of($name) $tree($name,WC) $added($name,WC) \
                $tree($name,BC) $added($name,BC) [get_full_name $reference($name)]]
    } else {
      puts [format "%-24s %-14s %8s %8s %8s %8s  %s" $name $unit_of($name) - - - - "synthesized, at the root"]
    }
  }
  puts [format "balanced edge %.1f ps at WC and %.1f ps at BC" $edge(WC) $edge(BC)]
  if {[info exists clock_loads_of(glue)]} {
    foreach corner {WC BC} {
      check_edge [lindex $clock_loads_of(glue) 0] $corner $edge($corner)
    }
    puts "[llength $clock_loads_of(glue)] glue registers on the balanced edge"
  }
  foreach corner {WC BC} {
    puts [format "top-level port delays count from %s at %.1f ps at %s" [get_full_name $::port_reference] \
              [clock_arrival $::port_reference $corner] $corner]
  }
}

# PATH REPORTS
# The region of a pin is the unit instance it sits in, the glue, or a port
proc region {pin_name} {
  set top [lindex [split $pin_name /] 0]
  if {$top eq $pin_name} {
    return "port"
  }
  if {[info exists ::unit_of($top)]} {
    return $top
  }
  return "glue"
}

proc crossing {path_end} {
  set regions {}
  foreach point [get_property $path_end points] {
    set name [region [get_full_name [get_property $point pin]]]
    if {[lindex $regions end] ne $name} {
      lappend regions $name
    }
  }
  return [join $regions " -> "]
}

# A search for one path per group can miss a path under a minimum or maximum
# delay exception (pps_i), so the path must match OpenSTA's own worst slack
proc worst_path {corner delay} {
  set worst [sta::worst_slack -corner $corner -$delay]
  set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                            -group_path_count 20000 -endpoint_path_count 1] 0]
  if {$path_end eq "" || abs([get_property $path_end slack] - $worst) > 0.05} {
    error "no path found with the worst $delay slack at $corner ($worst ps)"
  }
  return $path_end
}

proc failing_count {corner delay} {
  llength [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
               -group_path_count 1000000 -endpoint_path_count 1]
}

# One path is listed for each pair of registers, because the replicas and
# bits of one voted register mostly end the same path
proc list_paths {corner delay count args} {
  set listed {}
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                        -group_path_count 20000 -endpoint_path_count 1 {*}$args] {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set key [regsub -all {\[[0-9]+\]} [regsub -all {rep_[abc]_q} "$start $end" {rep_q}] {}]
    if {$key in $listed || [llength $listed] == $count} {
      continue
    }
    lappend listed $key
    puts [format "  %8.1f ps  %s -> %s" [get_property $path_end slack] $start $end]
    puts "             [crossing $path_end]"
  }
}

set count [expr {[info exists ::env(BLOCK_STA_COUNT)] ? $::env(BLOCK_STA_COUNT) : 10}]
foreach {corner delay check} {WC max setup BC min hold} {
  puts "\nWORST $check PATHS, $corner"
  # A path search frees the paths of the one before, so read the path first
  set path_end [worst_path $corner $delay]
  set endpoint [get_property $path_end endpoint]
  set crossing "path to [get_full_name $endpoint] crosses [crossing $path_end]"
  report_checks -path_delay $delay -corner $corner -format full_clock_expanded -digits 1 -to $endpoint
  puts $crossing
  puts "\nWORST $check PATHS BY REGISTER, $corner"
  list_paths $corner $delay $count
  if {$stage eq "mixed" && [llength $routed_names] > 0} {
    puts "\nWORST $check PATHS BY REGISTER THROUGH THE PORTS OF ROUTED UNITS, $corner"
    list_paths $corner $delay $count -through [get_pins [lmap name $routed_names {string cat $name /*}]]
  }
}

# SUMMARY
# One line per corner and check, for the layout table, which takes only a run
# of the final stage
set synthesized [lmap unit $units {expr {$unit in $routed ? [continue] : $unit}}]
switch $stage {
  final {
    set stage_text "routed units with their parasitics and propagated clock trees, balanced per corner"
  }
  mixed {
    set stage_text "not for the layout table: routed [expr {[llength $routed] > 0 ? [join $routed ", "] : "none"}],\
                    not routed [expr {[llength $synthesized] > 0 ? [join $synthesized ", "] : "none"}]"
  }
  synth {
    set stage_text "pre-placement run: synthesized units, no parasitics, ideal clocks at zero latency"
  }
}
puts "\nSUMMARY"
puts "stage $stage ($stage_text)"
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    # A path search frees the paths of the one before, so count first
    set failing [failing_count $corner $delay]
    set path_end [worst_path $corner $delay]
    if {$path_end eq ""} {
      error "no $check path at $corner"
    }
    puts [format "%s %s %+.1f ps, %d failing endpoints, %s -> %s" $corner $check \
              [get_property $path_end slack] $failing \
              [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
  }
}
