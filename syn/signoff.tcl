# Sign-off checks on the final layout

# The flow runs this hook inside a procedure, so the lines gather in a global
set ::signoff_lines {}

proc signoff_line {text} {
  lappend ::signoff_lines "signoff $text"
  puts "signoff $text"
}

# Setup and hold at each corner, on the extracted wires
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set slack [worst_slack $side -corner $corner]
    set verdict [expr {$slack < 0 ? "VIOLATED" : "met"}]
    signoff_line [format "%s %s worst slack %.1f ps %s" $corner $check $slack $verdict]
  }
}

# Recovery and removal at each corner, at the asynchronous pins of the
# registers. A design whose pins have no timed path gets no figure.
set ::sta_recovery_removal_checks_enabled 1
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check side} {recovery max removal min} {
    set ends {}
    if {[llength $async_pins] > 0} {
      set ends [find_timing_paths -path_delay $side -to $async_pins -corner $corner \
        -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    }
    if {[llength $ends] == 0} {
      signoff_line [format "%s %s worst slack none at %d asynchronous pins" \
        $corner $check [llength $async_pins]]
      continue
    }
    set slack [get_property [lindex $ends 0] slack]
    foreach end $ends {
      set slack [expr {min($slack, [get_property $end slack])}]
    }
    set verdict [expr {$slack < 0 ? "VIOLATED" : "met"}]
    signoff_line [format "%s %s worst slack %.1f ps %s" $corner $check $slack $verdict]
  }
}

# Signal nets with two or more pins and no wire
set checked 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr checked
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line "unrouted $unrouted of $checked nets"

# Violations that the detailed router left. The router writes its report even
# when it is empty, so a missing report means the check could not run.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set drc_count 0
  set channel [open $drc_report]
  foreach line [split [read $channel] "\n"] {
    if {[string match "violation type*" $line]} {
      incr drc_count
    }
  }
  close $channel
  signoff_line "drc $drc_count violations"
} else {
  signoff_line "drc report missing"
}

report_checks -path_delay max -group_path_count 5 -corner WC > $::env(REPORTS_DIR)/signoff_setup.txt
report_checks -path_delay min -group_path_count 5 -corner BC > $::env(REPORTS_DIR)/signoff_hold.txt
foreach {check side} {recovery max removal min} {
  set report $::env(REPORTS_DIR)/signoff_$check.txt
  close [open $report w]
  if {[llength $async_pins] > 0} {
    foreach corner $::env(CORNERS) {
      report_checks -path_delay $side -to $async_pins -group_path_count 5 -corner $corner >> $report
    }
  }
}
set signoff_file [open $::env(REPORTS_DIR)/signoff.txt w]
puts $signoff_file [join $::signoff_lines "\n"]
close $signoff_file
