rtl/lvr_prot.v
rtl/lvr_prot_detect.v
rtl/lvr_prot_seq.v
rtl/lvr_prot_log.v
rtl/lvr_prot_oc.v
