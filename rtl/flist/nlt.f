rtl/lvr_nlt_cap.v
rtl/lvr_nlt.v
