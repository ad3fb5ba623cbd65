fconfigure stdout -buffering line
set stage $::env(BLOCK_STAGE)
set units $::env(BLOCK_UNITS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

if {$stage ni {final synth}} {
  error "BLOCK_STAGE is $stage, not final or synth"
}

# INPUTS
# Every unit must have a result, so a unit that is not laid out fails the run
# instead of leaving its paths out
set missing {}
foreach unit $units {
  set results $::env(PNR_ROOT)/$unit/results/asap7/$unit/base
  if {$stage eq "synth"} {
    set inputs($unit) [list $results/1_2_yosys.v]
  } else {
    set inputs($unit) [list $results/6_final.v $results/6_final.spef]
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
if {$stage eq "final"} {
  foreach unit $units {
    set record $::env(PNR_ROOT)/$unit/commit.txt
    if {[file exists $record]} {
      set channel [open $record]
      puts "$unit laid out at [join [split [string trim [read $channel]] "\n"] ", "]"
      close $channel
    } else {
      puts "$unit laid out at an unrecorded commit"
    }
  }
}

# LIBRARIES
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach group [list AO_RVT_${process}_nldm_211120.lib.gz INVBUF_RVT_${process}_nldm_220122.lib.gz \
                     OA_RVT_${process}_nldm_211120.lib.gz SEQ_RVT_${process}_nldm_220123.lib \
                     SIMPLE_RVT_${process}_nldm_211120.lib.gz] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$group
  }
  read_liberty -corner $corner $lib_dir/fakeram7_2048x39.lib
}

# NETLISTS
foreach unit $units {
  read_verilog [lindex $inputs($unit) 0]
}
read_verilog $::env(GLUE)
link_design gs_subsystem

# Each unit instance must hold its netlist and see every input driven, because
# a port name that does not match leaves a pin unconnected with only a warning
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
if {$stage eq "final"} {
  foreach name [lsort [array names unit_of]] {
    read_spef -path $name [lindex $inputs($unit_of($name)) 1]
  }
}

# CONSTRAINTS
# The SDC of gs_subsystem applies, so only its clock and top-level port
# budgets take effect. After layout each unit's own tree is propagated below
# its clock pin, and every unit's clock pin and the glue flops sit at one
# ideal root, because the glue and its wires are not laid out.
read_sdc $::env(SDC)
if {$stage eq "final"} {
  set_propagated_clock [get_clocks clk]
} else {
  # The reset nets have no buffer trees before placement, so the reset is left
  # out and only the data paths are timed, as in make synth
  set_false_path -from [get_ports rst_ni] -comment "reset trees are built at placement"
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

proc worst_path {corner delay} {
  lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0
}

proc failing_count {corner delay} {
  llength [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
               -group_path_count 1000000 -endpoint_path_count 1]
}

# One path is listed for each pair of registers, because the replicas and
# bits of one voted register mostly end the same path
proc list_paths {corner delay count} {
  set listed {}
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                        -group_path_count 20000 -endpoint_path_count 1] {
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
  report_checks -path_delay $delay -corner $corner -format full_clock_expanded -digits 1
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] {
    puts "path to [get_full_name [get_property $path_end endpoint]] crosses [crossing $path_end]"
  }
  puts "\nWORST $check PATHS BY REGISTER, $corner"
  list_paths $corner $delay $count
}

# SUMMARY
# One line per corner and check, for the layout table
if {$stage eq "final"} {
  set stage_text "routed units with their parasitics and propagated clock trees"
} else {
  set stage_text "pre-placement run: synthesized units, no parasitics, ideal clocks"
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
