[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . --top lvr_reg -G NUM_RAILS=2 -G NUM_PHASES=2 lvr_reg.v lvr_reg_rail.v lvr_reg_trans.v lvr_reg_bank.v lvr_reg_phase.v lvr_reg_phcfg.v lvr_reg_apb_fv.sv
prep -top lvr_reg
async2sync

[files]
rtl/lvr_reg.v
rtl/lvr_reg_rail.v
rtl/lvr_reg_trans.v
rtl/lvr_reg_bank.v
rtl/lvr_reg_phase.v
rtl/lvr_reg_phcfg.v
rtl/include/lvr_params.vh
rtl/include/lvr_cfg.vh
rtl/include/lvr_states.vh
rtl/include/lvr_regmap.vh
formal/lvr_reg_apb_fv.sv
