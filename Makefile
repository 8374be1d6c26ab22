BUILD ?= build
TOP := crb_rdc
SIM_LIST := rtl/crb_rdc.f
SYN_LIST := rtl/crb_rdc_syn.f
INC_DIR := rtl/include
RAM_MACRO := fakeram7_256x256

# Yosys's abc can hang where TMPDIR is a long path.
export TMPDIR := /tmp

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci

TEST_TARGETS :=
FORMAL_TARGETS :=
LINT_TARGETS :=
CI_SHARED :=

# SHARED SIMULATION FLAGS
# For fragments: every Verilator build and run uses these.
VERILATOR_SIM := verilator --binary --timing --assert -Wall --x-initial unique --x-assign unique \
  -j 2 dv/lint/crb_rdc.vlt
SIM_RUN_ARGS := +verilator+rand+reset+2

# Every model build compiles with two jobs and one object per generated C++
# file. Verilator would otherwise join the files into one per job, so that a
# change anywhere in the design recompiles all of them.
VERILATOR_BUILD := --build-jobs 2 --output-groups 0

# C++ CACHE
# Verilator's C++ is compiled through ccache where it is installed, so the
# mutant copies and a rebuild after a small change compile only the files
# that changed. The cache sits in the build folder because CI starts with
# an empty HOME, and mutant copies share the cache of the tree they came
# from. The include files are written just before each compile, so their
# times are left out of the cache check, and their contents still count.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Parallel runs (top-level tests, coverage runs, mutants) follow the core
# count, so the same run fits a small machine.
JOBS ?= $(shell nproc)

# Wall-clock limit on each listed target, in seconds. The mutant run
# rebuilds the model once per row, so it has a limit of its own.
STEP_TIMEOUT ?= 1800
MUTANTS_TIMEOUT ?= 5400

# FRAGMENTS
# syn/config.mk is the OpenROAD flow's own design config and is read by the
# flow's Makefile only, so it is left out here.
FRAGMENTS := $(sort $(filter-out syn/config.mk,$(wildcard dv/*/*.mk dv/*/*/*.mk syn/*.mk)))
include $(FRAGMENTS)

.PHONY: ci lint lint-verilator lint-slang elab test formal mutants clean

# STEP RUNNER
# Each listed target runs in its own make, so one failure does not stop the
# rest, and a summary line per target ends the log. A time-out is a FAIL.
# An empty list fails, because a suite that runs nothing proves nothing.
define run_all
mkdir -p $(BUILD)/logs/$(1); \
status=0; summary=""; \
if [ -z "$(strip $(2))" ]; then echo "$(1): no targets listed"; exit 1; fi; \
for target in $(2); do \
  start=$$(date +%s); limit=$(STEP_TIMEOUT); \
  if [ $$target = mutants ]; then limit=$(MUTANTS_TIMEOUT); fi; \
  if timeout -k 10 $$limit $(MAKE) --no-print-directory $$target BUILD=$(BUILD) 2>&1 | tee $(BUILD)/logs/$(1)/$$target.log; then \
    result=PASS; \
  else \
    result=FAIL; status=1; \
  fi; \
  summary="$$summary$$(printf '%-4s %-32s %5ss' $$result $$target $$(( $$(date +%s) - start )))\n"; \
done; \
printf '\n$(1) summary\n'"$$summary"; \
exit $$status
endef

# POOLED STEP RUNNER
# As run_all, but at most the third argument's count of the listed targets
# run at a time, each in its own make and log and starting as soon as a
# slot is free, so the list is best given longest first. The logs are
# printed in list order once all have ended. Only targets that build into
# folders of their own may be listed together.
define run_pool
mkdir -p $(BUILD)/logs/$(1); \
if [ -z "$(strip $(2))" ]; then echo "$(1): no targets listed"; exit 1; fi; \
rm -f $(BUILD)/logs/$(1)/*.rc $(BUILD)/logs/$(1)/*.time; \
status=0; summary=""; \
for target in $(2); do \
  while [ "$$(jobs -rp | wc -l)" -ge $(3) ]; do wait -n || true; done; \
  limit=$(STEP_TIMEOUT); \
  if [ $$target = mutants ]; then limit=$(MUTANTS_TIMEOUT); fi; \
  echo "$(1): $$target started at $$(date -u +%H:%M:%S)"; \
  ( begin=$$(date +%s); \
    timeout -k 10 $$limit $(MAKE) --no-print-directory $$target BUILD=$(BUILD) \
      > $(BUILD)/logs/$(1)/$$target.log 2>&1; echo $$? > $(BUILD)/logs/$(1)/$$target.rc; \
    echo $$(( $$(date +%s) - begin )) > $(BUILD)/logs/$(1)/$$target.time ) & \
done; \
wait; \
for target in $(2); do \
  cat $(BUILD)/logs/$(1)/$$target.log; \
  if [ "$$(cat $(BUILD)/logs/$(1)/$$target.rc 2>/dev/null)" = 0 ]; then \
    result=PASS; \
  else \
    result=FAIL; status=1; \
  fi; \
  summary="$$summary$$(printf '%-4s %-32s %5ss' $$result $$target $$(cat $(BUILD)/logs/$(1)/$$target.time 2>/dev/null || echo -))\n"; \
done; \
printf '\n$(1) summary\n'"$$summary"; \
exit $$status
endef

# CI
# Lint runs first. The models and stimulus that several targets read
# (CI_SHARED, from the fragments) are then made once, JOBS recipes at a
# time, because targets that run side by side must not build the same file.
# Every test, coverage, elaboration and proof target then runs in a pool of
# JOBS slots, longest first, and the mutants come last, so that they fill
# the slots the shorter targets leave. Each target keeps its own log, limit
# and summary line, and any failure fails the run.
CI_LONGEST := formal-replay formal-fdts coverage test-fdts-model test-vit-ber test-fdts test-lock-many
CI_CHECKS = $(TEST_TARGETS) $(CHECKS)
CI_POOL = $(filter $(CI_CHECKS),$(CI_LONGEST)) $(filter-out $(CI_LONGEST),$(CI_CHECKS)) mutants

ci:
	@status=0; start=$$(date +%s); \
	( $(call run_all,ci,lint ci-shared) ) || status=1; \
	( $(call run_pool,ci-pool,$(CI_POOL),$(JOBS)) ) || status=1; \
	echo "ci: make ci took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# -k so that one failed build does not hide the state of the rest. A target
# whose input failed here fails again in the pool.
.PHONY: ci-shared
ci-shared:
	$(MAKE) --no-print-directory -k -j$(JOBS) $(CI_SHARED) BUILD=$(BUILD)

CHECKS = coverage elab $(FORMAL_TARGETS)

.PHONY: checks
checks:
	@$(call run_pool,checks,$(CHECKS),$(words $(CHECKS)))

# RAM MACRO STUB
# The ASAP7 macro has no model, so lint and elab of the synthesis list read
# this port-only blackbox. It is generated here and never part of the RTL.
define RAM_STUB
(* blackbox *)
module $(RAM_MACRO) (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  output [255:0] rd_out;
  input [7:0] addr_in;
  input we_in;
  input [255:0] wd_in;
  input clk;
  input ce_in;
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
endef

RAM_STUB_FILE := $(BUILD)/stub/$(RAM_MACRO).v

$(RAM_STUB_FILE): Makefile
	$(shell mkdir -p $(@D))$(file >$@,$(RAM_STUB))
	@echo "wrote $@"

# LINT
# Verilator and slang each see both shipped builds. Waivers live in
# dv/lint/crb_rdc.vlt (Verilator) and dv/lint/slang.args (slang), each with
# its reason. Warnings inside the generated RAM stub are suppressed, because
# it has ports and no body by design.
VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) $(wildcard dv/lint/crb_rdc.vlt)
SLANG_LINT := slang --top $(TOP) -Weverything -Werror --error-limit 0 $(shell grep -hv '^\s*\#' dv/lint/slang.args 2>/dev/null)

lint:
	@$(call run_all,lint,lint-verilator lint-slang $(LINT_TARGETS))

.PHONY: lint-verilator-sim
lint-verilator-sim:
	$(VERILATOR_LINT) -f $(SIM_LIST)

lint-verilator: lint-verilator-sim $(RAM_STUB_FILE)
	$(VERILATOR_LINT) -f $(SYN_LIST) $(RAM_STUB_FILE)

lint-slang: $(RAM_STUB_FILE)
	$(SLANG_LINT) -f $(SIM_LIST)
	$(SLANG_LINT) -f $(SYN_LIST) $(abspath $(RAM_STUB_FILE)) --suppress-warnings $(abspath $(RAM_STUB_FILE))

# ELAB
# Yosys elaborates the simulation list (behavioral RAM bank) and the
# synthesis list (ASAP7 bank over the blackbox stub). Each fails on a latch
# after proc, and check -assert fails on a combinational loop, an undriven
# net in use or a net with more than one driver.
define ELAB_SCRIPT
read_slang -f $(1) -I $(INC_DIR) --top $(TOP) $(2)
hierarchy -check -top $(TOP)
proc
select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_*
flatten
opt_clean
check -assert
endef

elab: elab-sim elab-syn

.PHONY: elab-sim elab-syn
elab-sim:
	$(shell mkdir -p $(BUILD)/elab)$(file >$(BUILD)/elab/sim.ys,$(call ELAB_SCRIPT,$(SIM_LIST),))
	yosys -q -l $(BUILD)/elab/sim.log -s $(BUILD)/elab/sim.ys

elab-syn: $(RAM_STUB_FILE)
	$(shell mkdir -p $(BUILD)/elab)$(file >$(BUILD)/elab/syn.ys,$(call ELAB_SCRIPT,$(SYN_LIST),$(RAM_STUB_FILE)))
	yosys -q -l $(BUILD)/elab/syn.log -s $(BUILD)/elab/syn.ys


# TEST AND FORMAL
test:
	@$(call run_all,test,$(TEST_TARGETS))

formal:
	@$(call run_all,formal,$(FORMAL_TARGETS))


# MUTANTS
# Planted faults run on copies under $(BUILD)/mutants, never on this tree.
mutants:
	MUTANT_JOBS=$${MUTANT_JOBS:-$(JOBS)} tools/mutants_run.sh $(BUILD)

clean:
	rm -rf $(BUILD)
