# Elaboration checks for one build, run after read_slang has read it
yosys hierarchy -check
yosys proc
yosys flatten
yosys opt_clean

# Latches and set-reset cells
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*

# Combinational loops, undriven and multiply driven nets
yosys check -assert
