# Worst slack at each corner and unrouted nets of a finished layout
set report [open $::env(REPORTS_DIR)/lvr_corners.txt w]

foreach {check kind corner} {setup max WC hold min BC setup max BC hold min WC} {
  set paths [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1 \
    -endpoint_path_count 1]
  if { [llength $paths] == 0 } {
    error "no $check path at corner $corner"
  }
  puts $report [format "%s %s worst_slack_ps %s" $check $corner \
    [sta::format_time [[lindex $paths 0] slack] 1]]
}

# A signal net with two or more pins and no routed wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
close $report
