# lvr_pwm unit testbench
TEST_LISTS += dv/unit/pwm/tests.txt
