rtl/lvr_reg.v
rtl/lvr_reg_rail.v
rtl/lvr_reg_trans.v
rtl/lvr_reg_bank.v
rtl/lvr_reg_phase.v
rtl/lvr_reg_phcfg.v
