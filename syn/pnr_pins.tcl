# Pin constraints of a unit run, sourced before pin placement
if {$::env(DESIGN_NAME) eq "lvr_reg"} {
  # Paths from an input port straight to an output port have 250 to 500
  # ps, so each such output is placed beside the inputs that drive it:
  # every paddr bit beside its copy on reg_tel_addr, and the telemetry
  # answer beside prdata and pslverr, which it is merged into.
  set grouped {}
  set width [llength [get_ports paddr*]]
  for {set bit 0} {$bit < $width} {incr bit} {
    set pair [list "paddr\[$bit\]" "reg_tel_addr\[$bit\]"]
    set_io_pin_constraint -group -order -pin_names $pair
    lappend grouped {*}$pair
  }

  set answer [list tel_map tel_wable pslverr]
  set width [llength [get_ports prdata*]]
  for {set bit 0} {$bit < $width} {incr bit} {
    lappend answer "tel_rdata\[$bit\]" "prdata\[$bit\]"
  }
  set_io_pin_constraint -group -order -pin_names $answer
  lappend grouped {*}$answer

  # Every other port goes to the four edges in turn, bit by bit. Placed
  # next to their flops, the status inputs of one unit end up on one
  # stretch of edge, and the hold buffers behind them congest it beyond
  # what global routing can clear.
  set edges {bottom right top left}
  set sets {{} {} {} {}}
  set count 0
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    if {$name in {clk rst_n rst_apb_n}} continue
    if {[lsearch -exact $grouped $name] >= 0} continue
    set edge [expr {$count % 4}]
    lset sets $edge [concat [lindex $sets $edge] [list $name]]
    incr count
  }
  for {set edge 0} {$edge < 4} {incr edge} {
    set_io_pin_constraint -region [lindex $edges $edge]:* -pin_names [lindex $sets $edge]
  }
}
