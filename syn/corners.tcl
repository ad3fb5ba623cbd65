set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
define_corners WC BC
foreach {corner process} {WC SS BC FF} {
  foreach group [list AO_RVT_${process}_nldm_211120.lib.gz INVBUF_RVT_${process}_nldm_220122.lib.gz \
                     OA_RVT_${process}_nldm_211120.lib.gz SEQ_RVT_${process}_nldm_220123.lib \
                     SIMPLE_RVT_${process}_nldm_211120.lib.gz] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$group
  }
  read_liberty -corner $corner $lib_dir/fakeram7_2048x39.lib
}
