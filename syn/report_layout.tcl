# Layout sign-off figures

# Runs after the final report, with the extracted parasitics loaded, and
# writes one figure a line into 6_layout.rpt for the summary of make pnr.
set report_dir $::env(REPORTS_DIR)
set figures_path [file join $report_dir 6_layout.rpt]
set figures [open $figures_path w]

# Return the slack, start and end of the worst path in a report
proc worst_path {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  set worst [list "" "" ""]
  set start ""
  set end ""
  foreach line [split $text \n] {
    regexp {^Startpoint: (\S+)} $line -> start
    regexp {^Endpoint: (\S+)} $line -> end
    if {[regexp {^\s*(-?[0-9.]+)\s+slack\s} $line -> slack]} {
      if {[lindex $worst 0] eq "" || $slack < [lindex $worst 0]} {
        set worst [list $slack $start $end]
      }
    }
  }
  return $worst
}

# Report the worst setup and hold path of each group at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [file join $report_dir 6_worst_${check}_${corner}.rpt]
    report_checks -path_delay $delay -corner $corner -digits 2 \
        -fields {slew cap fanout} > $path
    lassign [worst_path $path] slack start end
    puts "layout: $corner $check worst slack $slack ps, $start to $end"
    puts $figures "slack_${check}_${corner} $slack"
    puts $figures "path_${check}_${corner} $start $end"
  }
}

# Report the worst hold path into an output port at each corner, which
# checks the outputs against the earliest input change a neighbour assumes
foreach corner $::env(CORNERS) {
  set path [file join $report_dir 6_worst_hold_out_${corner}.rpt]
  report_checks -path_delay min -corner $corner -digits 2 -to [all_outputs] \
      -fields {slew cap fanout} > $path
  lassign [worst_path $path] slack start end
  puts "layout: $corner output hold worst slack $slack ps, $start to $end"
  puts $figures "slack_hold_out_${corner} $slack"
  puts $figures "path_hold_out_${corner} $start $end"
}

# Count signal nets with and without wires
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } else {
    lappend unrouted [$net getName]
  }
}
puts "layout: $routed_nets of $signal_nets signal nets routed"
puts $figures "nets_signal $signal_nets"
puts $figures "nets_routed $routed_nets"
puts $figures "nets_unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts "layout: unrouted net $name"
}

# Check the final wiring against the design rules
set drc_path [file join $report_dir 6_drc.rpt]
drt::check_drc -output_file $drc_path
set drc_count 0
if {[file exists $drc_path]} {
  set channel [open $drc_path]
  set drc_count [llength [regexp -all -inline -line {^\s*violation type} [read $channel]]]
  close $channel
}
puts "layout: $drc_count design rule violations"
puts $figures "drc_violations $drc_count"

close $figures
