# gatesyn script for one top
lassign $argv top source_list out_dir sdc_file threads
set libraries [lrange $argv 5 end]

# Slow-corner cells, macros last
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Sources and library folders from the file list
set sources {}
set folders {}
set channel [open $source_list]
foreach line [split [read $channel] "\n"] {
  regsub {(#|//).*} $line {} line
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[regexp {^-y\s+(\S+)$} $line -> folder]} {
    lappend folders -library_dir $folder
  } else {
    lappend sources $line
  }
}
close $channel
read_rtl -top $top {*}$folders {*}$sources

# Keep register polarity for the equivalence check
set_reset_inputs rst_n
set_design_rules -same_polarity

# Copy registers that fan out widely. The configuration and time words reach
# every calendar, and without copies synthesis gives up on the paths behind them.
set_register_copies -max_fanout 32

read_sdc $sdc_file

# Keep the stages for the equivalence check when layout asks for them
set hints [expr {[info exists ::env(SYNTH_HINTS)] && $::env(SYNTH_HINTS) eq "1"}]
if {$hints} {
  synthesize -stages $out_dir/stages
} else {
  synthesize
}

# Reports at the constrained period
report_results > $out_dir/results.txt
report_worst_slack -max -as_given > $out_dir/worst_slack.txt
report_checks -path_count 20 -format end -as_given > $out_dir/endpoints.txt
report_checks -path_count 20 -as_given > $out_dir/paths.txt
report_checks -path_count 20 -as_given \
  -from [all_registers] -to [all_registers] > $out_dir/register_paths.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
if {$hints} {
  write_hints $out_dir/hints
}
write_netlist $out_dir/$top.v
