# Probe run by hand, not part of the suite or CI: fresh draws of the
# loss-of-lock and recovery classes through the top-level testbench.
#   make -f probe/lol.mk probe-lol TREE=<tree> BUILD=<build> JOBS=2
# TREE gives the RTL, testbench, model and generators, and defaults to this
# clone. PROBE_COUNTS sets the sectors per operating point of each class.
# probe-lol-locate plays the sectors named in PROBE_LOCATE (name:symbol)
# again and counts their bits from that symbol on, in PROBE_OUT/locate.
PROBE_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
TREE ?= $(abspath $(PROBE_DIR)..)
BUILD ?= build
JOBS ?= 2
PROBE_SEED_SIM := 20261220
PROBE_COUNTS ?= half=640 tail=480 alone=80 spread=480
PROBE_BUILD := $(abspath $(BUILD))
PROBE_SIM := $(PROBE_BUILD)/top/obj/Vtb_crb_rdc
PROBE_OUT ?= $(PROBE_BUILD)/probe_lol

# The tree's generators are imported in place, so no byte code is written there.
export PYTHONDONTWRITEBYTECODE := 1

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.PHONY: probe-lol probe-lol-sim probe-lol-summary probe-lol-locate

probe-lol-sim:
	$(MAKE) -C $(TREE) $(PROBE_SIM) BUILD=$(PROBE_BUILD) JOBS=$(JOBS)

# Each file runs as test-top-% runs a test. A failed check inside a file
# is counted by the summary and does not stop the run.
probe-lol: probe-lol-sim
	rm -rf $(PROBE_OUT)
	python3 $(PROBE_DIR)gen_lol.py --tree $(TREE) --out $(PROBE_OUT) --jobs $(JOBS) \
	  $(addprefix --count ,$(PROBE_COUNTS))
	cd $(PROBE_OUT) && ls *.stim | sed 's/\.stim$$//' | xargs -P $(JOBS) -I{} sh -c \
	  '$(PROBE_SIM) +verilator+rand+reset+2 +verilator+seed+$(PROBE_SEED_SIM) +test={} \
	  +stim={}.stim >{}.log 2>&1; true'
	$(MAKE) -f $(PROBE_DIR)lol.mk probe-lol-summary TREE=$(TREE) BUILD=$(BUILD) PROBE_OUT=$(PROBE_OUT)

probe-lol-summary:
	python3 $(PROBE_DIR)gen_lol.py --tree $(TREE) --out $(PROBE_OUT) --summarise \
	  | tee $(PROBE_OUT)/summary.txt

probe-lol-locate: probe-lol-sim
	rm -rf $(PROBE_OUT)/locate
	python3 $(PROBE_DIR)gen_lol.py --tree $(TREE) --out $(PROBE_OUT)/locate --jobs $(JOBS) \
	  $(addprefix --locate ,$(PROBE_LOCATE))
	cd $(PROBE_OUT)/locate && ls *.stim | sed 's/\.stim$$//' | xargs -P $(JOBS) -I{} sh -c \
	  '$(PROBE_SIM) +verilator+rand+reset+2 +verilator+seed+$(PROBE_SEED_SIM) +test={} \
	  +stim={}.stim >{}.log 2>&1; true'
