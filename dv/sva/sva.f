dv/sva/lvr_rst_sync_chk.sv
dv/sva/lvr_cvt_gate_chk.sv
dv/sva/lvr_top_chk.sv
dv/sva/lvr_efe_chk.sv
