rtl/lvr_prot.v
