# lvr_ff reciprocal check
TEST_LISTS += dv/unit/ff/tests.txt
