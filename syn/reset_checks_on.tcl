# Reset checks from the reset tree on

# Time recovery and removal again once repair has buffered the reset net. The
# clock tree step writes this setting into its constraints, so every later
# step keeps it, and its hold repair pads removal as it pads hold.
set ::sta_recovery_removal_checks_enabled 1

# Walk the reset net through its buffers and inverters
set buffers 0
set sinks 0
set levels 0
set widest 0
set frontier [get_nets -of_objects [get_ports rst_n]]
while {[llength $frontier] > 0} {
  set next {}
  foreach net $frontier {
    set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
    set widest [expr {max($widest, [llength $loads])}]
    foreach pin $loads {
      set cell [get_cells -of_objects $pin]
      set master [get_property $cell liberty_cell]
      if {[get_property $master is_buffer] || [get_property $master is_inverter]} {
        incr buffers
        set output [get_pins -quiet -of_objects $cell -filter "direction == output"]
        lappend next {*}[get_nets -quiet -of_objects $output]
      } else {
        incr sinks
      }
    }
  }
  set frontier $next
  incr levels
}
puts "reset tree: rst_n reaches $sinks pins through $buffers buffers and inverters in $levels levels, widest net $widest pins"

# Report the worst recovery and removal ends
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  report_checks -path_delay max -to $async_pins -format end -group_path_count 3
  report_checks -path_delay min -to $async_pins -format end -group_path_count 3
}
