rtl/lvr_comp.v
rtl/lvr_comp_sched.v
rtl/lvr_comp_scale.v
rtl/lvr_comp_mac.v
rtl/lvr_comp_acc.v
rtl/lvr_comp_dcm.v
