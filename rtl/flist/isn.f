rtl/lvr_isn_factor.v
rtl/lvr_isn_path.v
rtl/lvr_isn_slope.v
rtl/lvr_isn_est.v
rtl/lvr_isn_cap.v
rtl/lvr_isn.v
rtl/lvr_bal_sum.v
rtl/lvr_bal.v
