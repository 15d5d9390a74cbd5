-f rtl/lvr_core.f
rtl/lvr_small.v
