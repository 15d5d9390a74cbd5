rtl/lvr_rst_sync.v
rtl/lvr_cvt_gate.v
rtl/lvr_top.v
