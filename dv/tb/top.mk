# Top-level harness
TEST_LISTS += dv/tb/tests.txt
