rtl/lvr_pwm_rail.v
rtl/lvr_pwm_channel.v
rtl/lvr_pwm_guard.v
rtl/lvr_pwm_slice.v
rtl/lvr_pwm_skip.v
rtl/lvr_pwm.v
rtl/lvr_phm.v
rtl/lvr_phm_auto.v
rtl/lvr_recip_tab.v
