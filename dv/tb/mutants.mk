# TOP-LEVEL SUITE FOR MUTANTS
# tools/mutants_run.sh runs this in place of test-top on a mutant's copy. It
# runs the same tests with the same known failures, but stops at the first
# result that would fail test-top, because that result alone kills the
# mutant. The model and stimulus are made by a nested make, since top.mk is
# read after this file.
.PHONY: mutant-test-top

mutant-test-top:
	$(MAKE) --no-print-directory $(TOP_SIM) $(TOP_STIM)/stamp
	@for test in $(TOP_TESTS); do \
	  known=no; \
	  for listed in $(TOP_KNOWN_FAIL); do [ "$$listed" = "$$test" ] && known=yes; done; \
	  if $(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +test=$$test \
	      +stim=$(TOP_STIM)/$$test.stim > $(TOP_BUILD)/$$test.log 2>&1 \
	      && grep -q "^TEST $$test PASS" $(TOP_BUILD)/$$test.log; then \
	    if [ $$known = yes ]; then echo "FAIL $$test passes but is listed as a known failure"; exit 1; fi; \
	  elif [ $$known = no ]; then \
	    echo "FAIL $$test (log $(TOP_BUILD)/$$test.log)"; exit 1; \
	  fi; \
	done; \
	echo "mutant-test-top: every result as test-top expects"

# TESTS FOR SURVIVING MUTANTS
# Written by dv/tb/gen_mutants.py into the top-level suite.
TOP_TESTS += held_lock spans_wait_own capture_lock_state spans_merge_edge spans_merge_kinds
