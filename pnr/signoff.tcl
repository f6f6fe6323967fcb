# Routed layout figures

set report_dir $::env(REPORTS_DIR)

# Worst path and failing endpoints at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set prefix $report_dir/6_signoff_${corner}_${delay}
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} > ${prefix}_worst.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 1000000 \
      -slack_max 0 -format end > ${prefix}_failing.rpt
  }
}

# Worst crossing path each way between the core clock and every sample clock
foreach corner $::env(CORNERS) {
  set crossing_report $report_dir/6_signoff_${corner}_crossing.rpt
  close [open $crossing_report w]
  foreach clock [all_clocks] {
    set sample_clock [get_name $clock]
    if {$sample_clock eq "clk_core"} {
      continue
    }
    foreach {launch capture} [list clk_core $sample_clock $sample_clock clk_core] {
      set handle [open $crossing_report a]
      puts $handle "crossing $launch to $capture"
      close $handle
      report_checks -path_delay max -corner $corner -from [get_clocks $launch] -to [get_clocks $capture] \
        -group_path_count 1 -format full_clock_expanded >> $crossing_report
    }
  }
}

# Count signal nets and those without wires
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
set routing [open $report_dir/6_signoff_routing.txt w]
puts $routing "signal nets $signal_nets"
puts $routing "unrouted nets $unrouted_nets"
close $routing
