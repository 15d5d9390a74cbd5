# Pre-placement timing of the synthesized netlist at both corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set out_dir $::env(LVR_TIMING_DIR)
set path_count 20
file mkdir $out_dir
set summary [open $out_dir/summary.txt w]

# Cells per unit
# Instances are grouped by their name below u_top. A flat netlist keeps the
# names of its flops only, so its gates count under "top".
set counts [dict create]
set cells [get_cells *]
foreach inst $cells {
  set unit top
  if { [regexp {^u_top[./](g_[^./]+\[[0-9]+\][./])?([^./]+)[./]} [get_full_name $inst] \
      -> generate child] } {
    set unit $child
  }
  dict incr counts $unit
}
puts $summary "cells total [llength $cells]"
foreach unit [lsort [dict keys $counts]] {
  puts $summary "cells $unit [dict get $counts $unit]"
}

# Buffer the reset tree
# Synthesis leaves the synchronized reset on one inverter that drives every
# flop, which alone costs tens of nanoseconds. The resizer's pre-placement
# mode buffers it, and any other net past its fanout or slew limit, in memory.
repair_design -pre_placement
puts $summary "buffered cells [expr {[llength [get_cells *]] - [llength $cells]}]"

# Data pins and outputs only
# The reset pins get their recovery and removal checks after placement.
set endpoints {}
foreach pin [all_registers -data_pins] {
  if { [get_property $pin lib_pin_name] == "D" } {
    lappend endpoints $pin
  }
}
if { [llength $endpoints] == 0 } {
  error "no flop data pins found"
}
set endpoints [concat $endpoints [all_outputs]]

proc endpoint_summary { kind corner endpoints } {
  set failing [find_timing_paths -path_delay $kind -corner $corner -to $endpoints \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path $failing {
    set total [expr {$total + [$path slack]}]
  }
  set worst [find_timing_paths -path_delay $kind -corner $corner -to $endpoints \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $worst] == 0 } {
    error "no $kind path found at corner $corner"
  }
  return [list [sta::format_time [[lindex $worst 0] slack] 1] [llength $failing] \
    [sta::format_time $total 1]]
}

# Worst slack per check and corner
foreach {check kind corner} {setup max WC hold min BC setup max BC hold min WC} {
  lassign [endpoint_summary $kind $corner $endpoints] worst failing total
  puts $summary [format "%s %s worst_slack_ps %s failing_endpoints %d total_negative_ps %s" \
    $check $corner $worst $failing $total]
}
close $summary

# Worst paths
# The JSON report goes deep enough to list the worst path of each register
# pair, because one wide register fills the first few hundred endpoints.
foreach {kind corner name} {max WC setup_wc min BC hold_bc} {
  report_checks -path_delay $kind -corner $corner -to $endpoints \
    -group_path_count 2000 -endpoint_path_count 1 -format json \
    > $out_dir/$name.json
  report_checks -path_delay $kind -corner $corner -to $endpoints \
    -group_path_count $path_count -endpoint_path_count 1 -fields {fanout cap slew} \
    -digits 1 > $out_dir/$name.txt
}
