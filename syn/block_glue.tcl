# Every unit of GLUE_UNITS becomes a black box named after its module, so the
# glue netlist instantiates the laid-out units by their own names. slang names
# a module with interface ports after its instance (gs_tcm$gs_subsystem.u_itcm)
# and flattens those ports the way a unit run does (fetch.pkt), so the ports
# already match the unit netlists and only the module names are merged.
set all_modules [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]

foreach unit $::env(GLUE_UNITS) {
  set modules [lsearch -all -inline -regexp $all_modules "^${unit}(\\$.*)?\$"]
  if {[llength $modules] == 0} {
    error "no instance of unit $unit in $::env(DESIGN_NAME)"
  }
  blackbox {*}[lmap module $modules {string cat "=" $module}]

  foreach module $modules {
    if {$module ne $unit} {
      chtype -map $module $unit
    }
  }
  if {[lindex $modules 0] ne $unit} {
    yosys rename [lindex $modules 0] $unit
  }
  foreach module [lrange $modules 1 end] {
    delete =$module
  }
}
