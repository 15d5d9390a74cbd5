-f rtl/lvr_core.f
rtl/lvr_large.v
