rtl/lvr_nlt.v
rtl/lvr_nlt_tests.v
rtl/lvr_nlt_past.v
rtl/lvr_nlt_sample.v
