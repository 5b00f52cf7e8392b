# Synthesis with gatesyn

# Run as: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS LIBERTY..
# The standard-cell libraries come first because the first one sets the units.
lassign $argv top file_list sdc out_dir threads
set libraries [lrange $argv 5 end]
if {$top eq "" || [llength $libraries] == 0} {
  error "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS LIBERTY.."
}
file mkdir $out_dir

# Return the source files of a file list
proc read_file_list {path} {
  set channel [open $path]
  set files {}
  foreach line [split [read $channel] \n] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files $line
  }
  close $channel
  return $files
}

# Return the text of a report
proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# Return the first line of a report that matches a pattern
proc first_match {path pattern} {
  foreach line [split [read_text $path] \n] {
    if {[regexp $pattern $line]} {
      return $line
    }
  }
  return ""
}

# Read libraries and sources
puts "synth: reading [llength $libraries] libraries"
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Keep each register's polarity so that equivalence can pair registers
set_design_rules -same_polarity
set_reset_inputs rst_ni

puts "synth: reading $file_list, top $top"
read_rtl -top $top -define SYNTHESIS [read_file_list $file_list]
read_sdc $sdc

# Build the netlist
puts "synth: mapping to cells"
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Write reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
report_check_types -violators > $out_dir/limits.txt

# Time data pins only, because the reset tree is built in layout
set data_ends [concat \
    [get_pins -hierarchical */D] \
    [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*"] \
        -filter "direction == input"] \
    [all_outputs]]
report_checks -to $data_ends -path_count 5 > $out_dir/timing.txt
report_checks -to $data_ends -format end -path_count 100000 -slack_max 0 \
    > $out_dir/failing.txt

# Print the figures
puts "synth: results of $top"
foreach key {cells registers area} {
  set line [first_match $out_dir/results.txt "^$key "]
  puts [format "  %-28s %s" $key [lindex $line 1]]
}
set worst [first_match $out_dir/timing.txt {^Endpoint .*slack}]
regexp {^Endpoint (\S+), slack (\S+)} $worst -> end_pin slack
set start_line [first_match $out_dir/timing.txt {^Startpoint }]
regexp {^Startpoint ([^,\s]+)} $start_line -> start_pin
puts [format "  %-28s %s ps" "worst setup slack, unbuffered" $slack]
puts [format "  %-28s %s" "worst path start" $start_pin]
puts [format "  %-28s %s" "worst path end" $end_pin]
set failing [llength [regexp -all -inline -line {^Endpoint } [read_text $out_dir/failing.txt]]]
puts [format "  %-28s %s (listed in failing.txt)" "failing endpoints" $failing]

# Slack of the layout estimate, which counts buffer trees and the clock tree
set estimate_slack ""
foreach line [split [read_text $out_dir/estimate.txt] \n] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)} $line -> path_slack]} {
    if {$estimate_slack eq "" || $path_slack < $estimate_slack} {
      set estimate_slack $path_slack
    }
  }
}
puts [format "  %-28s %s ps" "worst slack, layout estimate" $estimate_slack]
puts "synth: wrote $out_dir/$top.v"
