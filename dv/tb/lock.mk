# LOCK TARGET SWEEP
# The lock rule of lock_target over 202 sectors: start phases from -0.5 to
# +0.5 UI in 0.01 UI steps at +200 and -200 ppm, each with its own noise
# seed and data (dv/tb/gen_lock.py). It runs in the top-level testbench
# build, apart from test-top. The count check keeps a sweep that checks
# fewer sectors than written from passing.
.PHONY: test-lock-many
TEST_TARGETS += test-lock-many
LOCK_MANY_SECTORS := 202

test-lock-many: test-top-lock_many
	@summary=$$(grep "^LOCK SUMMARY lock_many:" $(BUILD)/top/lock_many.log); \
	echo "$$summary"; \
	if ! echo "$$summary" | grep -q ": $(LOCK_MANY_SECTORS) runs, $(LOCK_MANY_SECTORS) locked,"; then \
	  echo "test-lock-many: $(LOCK_MANY_SECTORS) locked sectors expected"; exit 1; \
	fi
