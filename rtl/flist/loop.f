rtl/lvr_efe.v
rtl/lvr_ref.v
rtl/lvr_cmd_avg.v
rtl/lvr_ff.v
rtl/lvr_ff_recip.v
rtl/lvr_ff_seed.v
