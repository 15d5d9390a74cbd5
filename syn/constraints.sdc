# Loire-VRC timing constraints: one 400 MHz clock

set clk_name clk
set clk_port_name clk
set clk_period 2500

# Port budgets
# Outside logic owns 40% of the cycle on either side of a port of the whole
# block. A unit laid out on its own is given 40% before its inputs and 60%
# after its outputs, so a path from one unit's flop to another's gets exactly
# one period over the two runs, and every unit port is at least as tight as
# a block port. The minimum input delay is a clock-to-output of the driving
# flop, and the negative minimum output delay is a hold time at the
# receiving flop.
if { [lsearch -exact {lvr_small lvr_large} $::env(DESIGN_NAME)] >= 0 } {
  set in_max_delay [expr {0.4 * $clk_period}]
  set out_max_delay [expr {0.4 * $clk_period}]
} else {
  set in_max_delay [expr {0.4 * $clk_period}]
  set out_max_delay [expr {0.6 * $clk_period}]
}
set in_min_delay 50
set out_min_delay -20

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock $clk_name -max $in_max_delay $data_inputs
set_input_delay -clock $clk_name -min $in_min_delay $data_inputs
set_output_delay -clock $clk_name -max $out_max_delay [all_outputs]
set_output_delay -clock $clk_name -min $out_min_delay [all_outputs]

# Telemetry window reads
# lvr_tel decodes the APB address of the setup phase and registers its
# answer, and lvr_reg merges that answer into prdata and pslverr after its
# own flops. In the lvr_reg run the address is passed through to lvr_tel by
# 50% of the cycle, and the merge leaves for the block ports with the block
# budget. In the lvr_tel run the address arrives at 50%.
# Ports are matched by bus name, because an index pattern on a port that
# the design lacks stops read_sdc.
if { $::env(DESIGN_NAME) == "lvr_reg" } {
  set_output_delay -clock $clk_name -max [expr {0.5 * $clk_period}] [get_ports reg_tel_addr]
  set_output_delay -clock $clk_name -max [expr {0.4 * $clk_period}] \
    [get_ports {prdata pslverr}]
}
if { $::env(DESIGN_NAME) == "lvr_tel" } {
  set_input_delay -clock $clk_name -max [expr {0.5 * $clk_period}] [get_ports reg_tel_addr]
}

# Command filter output
# ff_filt_u is the filtered command of the record in flight, read only by
# the testbench's monitor. No flop of the block receives it and the flat
# netlist drops it, so the lvr_ff run does not time it.
if { $::env(DESIGN_NAME) == "lvr_ff" } {
  set_false_path -to [get_ports ff_filt_u]
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The reset input asserts asynchronously and is released through
# lvr_rst_sync, so it has no timing relation to clk. A unit run is cut the
# same way, so the recovery of the synchronized reset is not timed there.
set_false_path -from [get_ports rst_n]
if { [lsearch -exact {lvr_reg lvr_tel} $::env(DESIGN_NAME)] >= 0 } {
  set_false_path -from [get_ports rst_apb_n]
}
