rtl/lvr_efe.v
rtl/lvr_ref.v
rtl/lvr_ff.v
