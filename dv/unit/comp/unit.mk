# lvr_comp unit testbench
TEST_LISTS += dv/unit/comp/tests.txt
