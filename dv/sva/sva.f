dv/sva/lvr_comp_chk.sv
dv/sva/lvr_comp_dcm_chk.sv
dv/sva/lvr_cvt_gate_chk.sv
dv/sva/lvr_efe_chk.sv
dv/sva/lvr_ff_chk.sv
dv/sva/lvr_phm_chk.sv
dv/sva/lvr_prot_chk.sv
dv/sva/lvr_prot_log_chk.sv
dv/sva/lvr_pwm_chk.sv
dv/sva/lvr_ref_chk.sv
dv/sva/lvr_reg_chk.sv
dv/sva/lvr_rst_sync_chk.sv
dv/sva/lvr_top_chk.sv
dv/sva/lvr_isn_chk.sv
dv/sva/lvr_bal_chk.sv
dv/sva/lvr_tel_chk.sv
dv/sva/lvr_nlt_chk.sv
dv/sva/lvr_top_cov.sv
