`verilator_config

// Counters on the RTL only. The checkers and the monitor run every cycle and
// coverage.py reads rtl/ alone, so their line counters only cost time. Their
// cover properties are kept.
coverage_off -file "dv/*"
