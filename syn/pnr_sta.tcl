# Setup timing of a unit's synthesized netlist at the slow corner, before
# placement, with the current port budgets.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
read_liberty $lib_dir/fakeram7_2048x39.lib
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(UNIT)
read_sdc $::env(PNR_SDC)

# The reset nets get their buffer trees only in placement, so before it the
# reset ports are left out and only the data paths are timed
set reset_ports [get_ports -quiet {rst_ni core_rst_ni}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

report_worst_slack -max -digits 1

# PATH CLASSES
# Port paths depend on the neighbours' budgets and register paths do not, so
# each class is listed on its own with its worst endpoints.
set count [expr {[info exists ::env(PNR_STA_COUNT)] ? $::env(PNR_STA_COUNT) : 5}]
set classes [list \
    "register to register" [all_registers -clock_pins] [all_registers -data_pins] \
    "input to register"    [all_inputs -no_clocks]    [all_registers -data_pins] \
    "register to output"   [all_registers -clock_pins] [all_outputs] \
    "input to output"      [all_inputs -no_clocks]    [all_outputs]]

foreach {label from to} $classes {
  puts ""
  puts "$label"
  set paths [find_timing_paths -path_delay max -from $from -to $to -sort_by_slack \
                 -group_path_count $count -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    puts "  no path"
    continue
  }
  foreach path $paths {
    set points [get_property $path points]
    puts [format "  %8.1f ps  arrival %7.1f  %s -> %s" [get_property $path slack] \
              [get_property [lindex $points end] arrival] \
              [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}
