[options]
mode prove
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top lvr_comp -G NUM_RAILS=2 -G NUM_PHASES=2 lvr_comp.v lvr_comp_sched.v lvr_comp_scale.v lvr_comp_mac.v lvr_comp_acc.v lvr_comp_dcm.v lvr_recip_tab.v lvr_comp_bank_fv.sv
prep -top lvr_comp
async2sync

[files]
rtl/lvr_comp.v
rtl/lvr_comp_sched.v
rtl/lvr_comp_scale.v
rtl/lvr_comp_mac.v
rtl/lvr_comp_acc.v
rtl/lvr_comp_dcm.v
rtl/lvr_recip_tab.v
rtl/include/lvr_params.vh
rtl/include/lvr_cfg.vh
rtl/include/lvr_states.vh
formal/lvr_comp_bank_fv.sv
