rtl/lvr_comp.v
