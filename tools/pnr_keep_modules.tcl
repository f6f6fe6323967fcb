# Keep kept modules' ports through layout

# Set before any step of each stage, as the router reads it when a step starts
set_opt_config -keep_module_ports 1

# Keep the netlist's inverters and logic as synthesis built them. Repair after the clock tree took
# out inverters whose outputs reach only unit inputs unused inside the unit, and left those inputs
# and the unit outputs that fed them undriven in the hierarchical netlist.
set_opt_config -keep_logic 1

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

# Pin that drives a top-level net, as "inst|modinst|port name pin", or empty
proc pnr_net_driver {net} {
  foreach iterm [$net getITerms] {
    if {[[$iterm getMTerm] getIoType] ne "INPUT"} {
      return [list inst [[$iterm getInst] getName] [[$iterm getMTerm] getName]]
    }
  }
  foreach bterm [$net getBTerms] {
    if {[$bterm getIoType] ne "OUTPUT"} {
      return [list port [$bterm getName] ""]
    }
  }
  foreach moditerm [$net getModITerms] {
    if {[[$moditerm getChildModBTerm] getIoType] ne "INPUT"} {
      return [list modinst [[$moditerm getParent] getName] [$moditerm getName]]
    }
  }
  return {}
}

# Flat net on a driver pin that was recorded, or empty
proc pnr_flat_net {block kind owner pin} {
  switch $kind {
    inst {
      set inst [$block findInst $owner]
      if {$inst eq "NULL"} { return "" }
      set iterm [$inst findITerm $pin]
      if {$iterm eq "NULL" || [$iterm getNet] eq "NULL"} { return "" }
      return [[$iterm getNet] getName]
    }
    port {
      set bterm [$block findBTerm $owner]
      if {$bterm eq "NULL" || [$bterm getNet] eq "NULL"} { return "" }
      return [[$bterm getNet] getName]
    }
    modinst {
      set modinst [$block findModInst $owner]
      if {$modinst eq "NULL"} { return "" }
      set moditerm [$modinst findModITerm $pin]
      if {$moditerm eq "NULL"} { return "" }
      set inner [[$moditerm getChildModBTerm] getModNet]
      if {$inner eq "NULL"} { return "" }
      foreach iterm [$inner getITerms] {
        if {[$iterm getNet] ne "NULL"} { return [[$iterm getNet] getName] }
      }
    }
  }
  return ""
}

# Record the drivers of the top-level nets at the first stage, and in later stages join each unit
# input that a repair left without a driver back to the net of its recorded driver. Buffering of a
# net that also reaches a unit input unused inside the unit moves the driver to a new net and leaves
# the old one with that input alone. The flat netlist is whole, but the proof refuses the undriven
# net, and the input must carry the driver's value because the top job compares the unit's pins.
proc pnr_join_unit_inputs {} {
  set block [ord::get_db_block]
  set top [$block getTopModule]
  set record $::env(RESULTS_DIR)/kg_top_drivers.txt
  if {![file exists $record]} {
    set handle [open $record w]
    foreach net [$top getModNets] {
      set driver [pnr_net_driver $net]
      if {[llength $driver]} {
        puts $handle "[$net getName] $driver"
      }
    }
    close $handle
    puts "pnr: recorded the drivers of the top-level nets in $record"
    return
  }
  set handle [open $record]
  foreach line [split [read $handle] "\n"] {
    if {[llength $line] >= 3} {
      set drivers([lindex $line 0]) [lrange $line 1 end]
    }
  }
  close $handle

  set joined 0
  set left 0
  foreach net [$top getModNets] {
    if {[llength [pnr_net_driver $net]]} { continue }
    set loads [$net getModITerms]
    if {![llength $loads] || [llength [$net getITerms]] || [llength [$net getBTerms]]} { continue }

    # Only unit inputs with nothing inside are joined, so that no flat net changes
    set empty 1
    foreach moditerm $loads {
      set inner [[$moditerm getChildModBTerm] getModNet]
      if {$inner ne "NULL" && [llength [$inner getITerms]]} { set empty 0 }
    }
    set name [$net getName]
    set flat ""
    if {$empty && [info exists drivers($name)]} {
      set flat [pnr_flat_net $block {*}$drivers($name)]
    }
    if {$flat eq ""} {
      puts "pnr: top-level net $name has no driver and was left as it is"
      incr left
      continue
    }
    foreach moditerm $loads {
      set pin "[[$moditerm getParent] getName]/[$moditerm getName]"
      connect_pin $flat $pin
      puts "pnr: joined $pin to $flat, the net of its driver in synthesis"
      incr joined
    }
  }
  puts "pnr: joined $joined unit inputs to their drivers' nets, $left undriven nets left"
}
pnr_join_unit_inputs
