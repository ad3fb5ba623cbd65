# Pre-placement timing of the synthesized netlist at the slow and fast corners.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set netlist results/asap7/gs_subsystem/base/1_2_yosys.v

define_corners slow fast
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty -corner slow $lib_dir/asap7sc7p5t_$group
}
foreach group {AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz OA_RVT_FF_nldm_211120.lib.gz
               SEQ_RVT_FF_nldm_220123.lib SIMPLE_RVT_FF_nldm_211120.lib.gz} {
  read_liberty -corner fast $lib_dir/asap7sc7p5t_$group
}
read_liberty -corner slow $lib_dir/fakeram7_2048x39.lib
read_liberty -corner fast $lib_dir/fakeram7_2048x39.lib
read_verilog $netlist
link_design gs_subsystem
read_sdc $::env(REPO)/syn/constraints.sdc

# The reset net is unbuffered before placement, so only data pins are timed here
set_false_path -from [get_ports rst_ni] -comment "reset tree is built at placement"

# A search for one path per group can miss a path under a minimum or maximum
# delay exception (pps_i), so the path reported ends at the worst endpoint
foreach {delay corner} {max slow min fast} {
  set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                            -group_path_count 20000 -endpoint_path_count 1] 0]
  set endpoint [get_property $path_end endpoint]
  report_checks -path_delay $delay -corner $corner -format full -digits 1 -to $endpoint
}
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
report_check_types -max_delay -violators -format end

# Timed paths from pps_i, which only the synchronizer should load
puts "timed paths from pps_i"
report_checks -from [get_ports pps_i] -path_delay min_max -format summary -digits 1

# FAILING PATHS
puts "failing setup paths, slow corner"
report_checks -path_delay max -corner slow -slack_max 0 -group_path_count 100000 \
    -endpoint_path_count 1 -format summary -digits 1
puts "failing hold paths, fast corner"
report_checks -path_delay min -corner fast -slack_max 0 -group_path_count 100000 \
    -endpoint_path_count 1 -format summary -digits 1
