[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top lvr_pwm_guard_fv -G DUTY=1 lvr_pwm_guard.v lvr_pwm_guard_fv.sv
prep -top lvr_pwm_guard_fv
async2sync

[files]
rtl/lvr_pwm_guard.v
lvr_params.vh @FORMAL_DIR@/small/lvr_params.vh
formal/lvr_pwm_guard_fv.sv
