`verilator_config
// Waivers, each with its reason
// lvr_prot takes the overcurrent and hold fields of its bus once it checks them
lint_off -rule UNUSEDSIGNAL -file "*rtl/lvr_prot.v" -match "*reg_cfg_prot*"
