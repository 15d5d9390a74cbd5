# Loop identification routine of sw/lvr_lid.c
TEST_LISTS += dv/unit/lid/tests.txt
TEST_TARGETS += test-lid

LID_BUILD := $(BUILD)/unit_lid
LID_CFLAGS := -std=c99 -O2 -Wall -Wextra -Werror -Isw

.PHONY: test-lid
test-lid:
	mkdir -p $(LID_BUILD) $(RESULTS)
	-{ $(CC) $(LID_CFLAGS) -o $(LID_BUILD)/test_lid dv/unit/lid/test_lid.c sw/lvr_lid.c -lm \
		&& $(LID_BUILD)/test_lid \
		|| echo "lid test did not build or run"; \
	} > $(RESULTS)/lid.log 2>&1
