rtl/lvr_efe.v
rtl/lvr_ref.v
rtl/lvr_ff_filt.v
rtl/lvr_ff.v
rtl/lvr_ff_ll.v
rtl/lvr_ff_recip.v
rtl/lvr_ff_seed.v
