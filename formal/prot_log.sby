[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . --top lvr_prot_log_fv lvr_prot_log.v lvr_prot_log_fv.sv
prep -top lvr_prot_log_fv
async2sync

[files]
rtl/lvr_prot_log.v
rtl/include/lvr_params.vh
formal/lvr_prot_log_fv.sv
