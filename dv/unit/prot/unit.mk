# lvr_prot unit testbench
TEST_LISTS += dv/unit/prot/tests.txt
