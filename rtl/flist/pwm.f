rtl/lvr_pwm.v
rtl/lvr_phm.v
