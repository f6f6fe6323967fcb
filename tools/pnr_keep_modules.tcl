# Keep kept modules' ports through layout

# Set before any step of each stage, as the router reads it when a step starts
set_opt_config -keep_module_ports 1

# Keep timing-driven placement from rebuilding logic, which left unit inputs undriven in the
# hierarchical netlist although the ports were kept
set_opt_config -placement_remap 0

# Leave dead logic in place. The floorplan's dead logic removal takes out cones that cross unit
# ports and leaves those ports undriven in the hierarchical netlist, which the proof refuses.
if {![info exists ::pnr_dead_logic_kept]} {
  set ::pnr_dead_logic_kept 1
  rename ::eliminate_dead_logic ::router_eliminate_dead_logic
  proc ::eliminate_dead_logic {args} {
    puts "pnr: dead logic left in place to keep the unit ports whole"
  }
}
