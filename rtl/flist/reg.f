rtl/lvr_reg.v
