# Keep kept modules' ports through layout

# Set before any step of each stage, as the router reads it when a step starts
set_opt_config -keep_module_ports 1

# Leave dead logic and synthesis buffers in place. The floorplan's dead logic removal and the
# buffer removal before timing-driven placement take out cells at unit ports and leave those ports
# undriven in the hierarchical netlist, although the flat nets stay whole, and the proof refuses it.
foreach command {eliminate_dead_logic remove_buffers} {
  if {![info exists ::pnr_kept($command)]} {
    set ::pnr_kept($command) 1
    rename ::$command ::router_$command
    proc ::$command {args} "puts {pnr: $command skipped to keep the unit ports whole}"
  }
}
