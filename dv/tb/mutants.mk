# TOP-LEVEL SUITE FOR MUTANTS
# tools/mutants_run.sh runs this in place of test-top on a mutant's copy. It
# runs the same tests, judged against the same known failures by
# dv/tb/top_verdict.sh, but stops at the first result that would fail
# test-top, because that result alone kills the mutant. The tests run shortest first by the times that the baseline's
# test-top left in $(TOP_BUILD)/times, so that a mutant killed by a short
# test does not wait for the long ones. A test with no time runs first. The
# model and stimulus are made by a nested make, since top.mk is read after
# this file.
.PHONY: mutant-test-top

mutant-test-top:
	$(MAKE) --no-print-directory $(TOP_SIM) $(TOP_STIM)/stamp
	@order=$$(for test in $(TOP_TESTS); do \
	    time=$$(awk -v name=$$test '$$1 == name { print $$2 }' $(TOP_BUILD)/times 2>/dev/null); \
	    echo "$${time:-0} $$test"; \
	  done | sort -n -s -k1,1 | cut -d' ' -f2); \
	test "$$(echo $$order | wc -w)" -eq $(words $(TOP_TESTS)) || { echo "FAIL the test order lost a test"; exit 1; }; \
	for test in $$order; do \
	  result=FAIL; \
	  limit=; case " $(TOP_KNOWN_FAIL) " in *" $$test:sva."*) limit=+verilator+error+limit+100000 ;; esac; \
	  if $(TOP_SIM) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) +test=$$test $$limit \
	      +stim=$(TOP_STIM)/$$test.stim > $(TOP_BUILD)/$$test.log 2>&1 \
	      && grep -q "^TEST $$test PASS" $(TOP_BUILD)/$$test.log; then \
	    result=PASS; \
	  fi; \
	  outcome=$$(dv/tb/top_verdict.sh $$test $(TOP_BUILD)/$$test.log $$result "$(TOP_KNOWN_FAIL)"); \
	  case $$outcome in \
	    PASS | KNOWN*) ;; \
	    *) echo "FAIL $$test: $$outcome (log $(TOP_BUILD)/$$test.log)"; exit 1 ;; \
	  esac; \
	done; \
	echo "mutant-test-top: every result as test-top expects"

# MUTANT MODEL BUILDS
# The runner builds the model of a row's test on its own before the run, so
# that a mutant that does not build is told apart from one that is killed.
# A test with no entry here fails to build.
.PHONY: mutant-build-test-top mutant-build-test-vit mutant-build-test-fdts mutant-build-test-itp

mutant-build-test-top:
	$(MAKE) --no-print-directory $(TOP_SIM) $(TOP_STIM)/stamp

mutant-build-test-top-%: mutant-build-test-top
	@:

mutant-build-test-vit:
	$(MAKE) --no-print-directory $(VIT_SIM)

mutant-build-test-fdts:
	$(MAKE) --no-print-directory $(FDTS_UNIT_DIR)/obj/Vcrb_fdts_tb $(FDTS_UNIT_DIR)/cases.list

mutant-build-test-itp:
	$(MAKE) --no-print-directory $(ITP_UNIT_SIM) $(ITP_UNIT_DIR)/all.list

# TESTS FOR SURVIVING MUTANTS
# Written by dv/tb/gen_mutants.py into the top-level suite.
TOP_TESTS += held_lock spans_wait_own capture_lock_state spans_merge_edge spans_merge_kinds
