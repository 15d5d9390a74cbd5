rtl/lvr_nlt.v
