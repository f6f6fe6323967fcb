# Synthesis of one build at the slow corner

lassign $argv top file_list sdc out_dir threads

# Expand a file list into sources and include folders
proc read_list {path sources_name includes_name} {
  upvar $sources_name sources
  upvar $includes_name includes
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_list [lindex $words $index] sources includes
    } elseif {[string match +incdir+* $word]} {
      lappend includes [string trimright [string range $word 8 end] +]
    } elseif {[string match -* $word]} {
      incr index
    } elseif {[regexp {\.(sv|v)$} $word]} {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
read_list $file_list sources includes

# Libraries: standard cells first, as the first sets the units, then the macros
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$::env(SYNTH_LIBS)
set_thread_count $threads

# Buffer signals read by 16 or more register pins, as placement repair will, so reports time those trees
set_layout_estimate -figures {pin_trees 16}

set include_options {}
foreach folder $includes {
  lappend include_options -include $folder
}
# Keep register polarity so the netlist can be proved against the RTL
set_design_rules -same_polarity

# Leave the named units out as black boxes
set box_options {}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach unit $::env(SYNTH_BLACKBOXES) {
    lappend box_options -blackbox $unit
  }
}

read_rtl -top $top {*}$include_options {*}$box_options {*}$sources

# Keep the named units whole, with the ports of the text, so each can be proved alone
if {[info exists ::env(SYNTH_KEEP_UNITS)] && $::env(SYNTH_KEEP_UNITS) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP_UNITS)
}
link_design $top
read_sdc $sdc

# Write the netlist, the inner stages for an equivalence proof, or both
set outputs {netlist stages}
if {[info exists ::env(SYNTH_OUTPUTS)]} {
  set outputs $::env(SYNTH_OUTPUTS)
}
foreach output $outputs {
  if {[lsearch -exact {netlist stages} $output] < 0} {
    error "unknown output $output in SYNTH_OUTPUTS"
  }
}
if {[lsearch -exact $outputs stages] >= 0} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}
if {[lsearch -exact $outputs netlist] >= 0} {
  file mkdir $out_dir
  write_netlist $out_dir/$top.v
}

# Report the worst path each way between every two clocks, and say where none is found
proc report_crossings {} {
  set names {}
  foreach clock [all_clocks] {
    lappend names [get_name $clock]
  }
  if {[llength $names] < 2} {
    puts "one clock only"
    return
  }
  foreach launch $names {
    foreach capture $names {
      if {$launch ne $capture} {
        puts "crossing $launch to $capture"
        report_checks -from [get_clocks $launch] -to [get_clocks $capture] -path_count 1
      }
    }
  }
}

# Reports, each under a marked heading for the report reader
foreach {heading command} {
  "worst slack" {report_worst_slack -max}
  "total negative slack" {report_tns -max}
  "endpoints" {report_checks -group_path_count 1000000 -format end}
  "worst paths" {report_checks -path_count 20}
  "crossing paths" {report_crossings}
  "cell usage" {report_cell_usage}
} {
  puts "==== $heading ===="
  eval $command
}
puts "==== end ===="
