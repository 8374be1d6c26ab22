# COVERAGE
# The top-level suite and the unit testbenches of crb_itp, crb_vit and
# crb_fdts are built again with line and user coverage (toggle off) and run
# with the tests and seeds of make test. The counters of the passing runs are
# merged, the rows of exclusions.txt are taken out, and each measure is
# compared with its target. Testbench and checker code is not counted
# (cov_off.vlt), but the checkers' cover properties are.
.PHONY: coverage cov-top cov-itp cov-vit cov-fdts

COV_DIR := $(BUILD)/cov
COV_TARGET := 90
# The instrumented models are compiled at -O1. At -Os the top-level build
# takes longer than its faster runs save, and at -O0 it builds no faster
# than at -O1 while its tests run four times slower.
COV_FLAGS := --coverage-line --coverage-user dv/cov/cov_off.vlt \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_REPORT := python3 dv/cov/cov_report.py
COV_UNITS := itp vit fdts
COV_JOBS ?= $(JOBS)

# Measures allowed to miss their target without failing the run, from
# lines, branches and covers. A listed measure that is met fails the run,
# so the list cannot go stale. Each entry is also a line of the README's
# known issues. None is listed now.
COV_KNOWN_UNMET :=

COV_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(SIM_LIST))
COV_SVA := $(wildcard dv/sva/*.sv)
COV_TB := $(wildcard dv/tb/*.sv)
COV_BUILD_DEPS := $(COV_RTL) $(wildcard rtl/include/*.vh) dv/cov/cov.mk dv/cov/cov_off.vlt

# TOP-LEVEL SUITE
COV_TOP_SIM := $(COV_DIR)/top/obj/Vtb_crb_rdc

$(COV_TOP_SIM): $(COV_BUILD_DEPS) $(COV_SVA) $(COV_TB) $(SIM_LIST) dv/tb/top.mk
	mkdir -p $(@D)
	verilator $(TOP_FLAGS) $(COV_FLAGS) --Mdir $(@D) -f $(SIM_LIST) $(TOP_SVA) $(TOP_TB) \
	  > $(COV_DIR)/top/build.log 2>&1 || { tail -30 $(COV_DIR)/top/build.log; exit 1; }

# COV_JOBS top-level tests run at a time.
cov-top: $(COV_TOP_SIM) $(BUILD)/top/stim/stamp dv/tb/run_top.sh
	dv/tb/run_top.sh $(COV_TOP_SIM) $(TOP_STIM) $(COV_DIR)/top $(TOP_SEED) $(COV_JOBS) "$(TOP_KNOWN_FAIL)" yes \
	  $(TOP_TESTS)

# REPLAY INTERPOLATOR UNIT
COV_ITP_SIM := $(COV_DIR)/itp/obj/Vcrb_itp_tb

$(COV_ITP_SIM): $(COV_BUILD_DEPS) dv/unit/itp/crb_itp_tb.sv dv/sva/crb_itp_sva.sv dv/sva/crb_itp_bind.sv \
		dv/unit/itp/itp_unit.mk
	mkdir -p $(@D)
	verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET $(wildcard dv/lint/crb_rdc.vlt) \
	  --x-initial unique --x-assign unique $(VERILATOR_BUILD) $(COV_FLAGS) \
	  -Irtl/include --top-module crb_itp_tb --Mdir $(@D) \
	  $(ITP_UNIT_RTL) $(ITP_UNIT_SVA) $(ITP_UNIT_BIND) dv/unit/itp/crb_itp_tb.sv \
	  > $(COV_DIR)/itp/build.log 2>&1 || { tail -30 $(COV_DIR)/itp/build.log; exit 1; }

cov-itp: $(COV_ITP_SIM) $(BUILD)/unit/itp/all.list
	rm -rf $(COV_DIR)/itp/dat; mkdir -p $(COV_DIR)/itp/dat
	$(COV_ITP_SIM) +verilator+rand+reset+2 +verilator+seed+17 +cases=$(BUILD)/unit/itp/all.list \
	  +verilator+coverage+file+$(COV_DIR)/itp/dat/itp.dat > $(COV_DIR)/itp/test.log 2>&1
	grep -q '^itp unit: PASS' $(COV_DIR)/itp/test.log
	test -s $(COV_DIR)/itp/dat/itp.dat

# VITERBI UNIT
# vit_tests.py starts the testbench once per case, so a wrapper gives each
# run a counter file of its own.
COV_VIT_SIM := $(COV_DIR)/vit/obj/Vtb_crb_vit

$(COV_VIT_SIM): $(COV_BUILD_DEPS) dv/unit/vit/tb_crb_vit.sv dv/unit/vit/tb_crb_vit.vlt dv/unit/vit/vit.mk \
		$(wildcard dv/sva/crb_vit*.sv)
	mkdir -p $(@D)
	verilator $(VIT_FLAGS) $(COV_FLAGS) --Mdir $(@D) $(VIT_RTL) $(VIT_SVA) $(VIT_TB) \
	  > $(COV_DIR)/vit/build.log 2>&1 || { tail -30 $(COV_DIR)/vit/build.log; exit 1; }

cov-vit: $(COV_VIT_SIM)
	rm -rf $(COV_DIR)/vit/dat $(COV_DIR)/vit/cases; mkdir -p $(COV_DIR)/vit/dat
	printf '#!/bin/sh\nexec %s "+verilator+coverage+file+%s/$$$$.dat" "$$@"\n' \
	  $(abspath $(COV_VIT_SIM)) $(abspath $(COV_DIR)/vit/dat) > $(COV_DIR)/vit/sim.sh
	chmod +x $(COV_DIR)/vit/sim.sh
	python3 dv/unit/vit/vit_tests.py --sim $(COV_DIR)/vit/sim.sh --out $(COV_DIR)/vit/cases \
	  > $(COV_DIR)/vit/test.log 2>&1 || { tail -30 $(COV_DIR)/vit/test.log; exit 1; }
	grep -q '^test-vit: PASS' $(COV_DIR)/vit/test.log
	test "$$(ls $(COV_DIR)/vit/dat/*.dat | wc -l)" -eq "$$(grep -c '^PASS' $(COV_DIR)/vit/test.log)"

# TENTATIVE DETECTOR UNIT
COV_FDTS_SIM := $(COV_DIR)/fdts/obj/Vcrb_fdts_tb

$(COV_FDTS_SIM): $(COV_BUILD_DEPS) dv/unit/fdts/crb_fdts_tb.sv dv/sva/crb_fdts_sva.sv \
		dv/formal/fdts/crb_fdts_nearest.sv dv/unit/fdts/fdts_unit.mk
	mkdir -p $(@D)
	verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET $(wildcard dv/lint/crb_rdc.vlt) \
	  --x-initial unique --x-assign unique $(VERILATOR_BUILD) $(COV_FLAGS) \
	  -Irtl/include --top-module crb_fdts_tb --Mdir $(@D) \
	  $(FDTS_UNIT_RTL) dv/formal/fdts/crb_fdts_nearest.sv dv/sva/crb_fdts_sva.sv \
	  dv/unit/fdts/crb_fdts_tb.sv > $(COV_DIR)/fdts/build.log 2>&1 \
	  || { tail -30 $(COV_DIR)/fdts/build.log; exit 1; }

cov-fdts: $(COV_FDTS_SIM) $(BUILD)/unit/fdts/cases.list
	rm -rf $(COV_DIR)/fdts/dat; mkdir -p $(COV_DIR)/fdts/dat
	$(COV_FDTS_SIM) +verilator+rand+reset+2 +verilator+seed+11 +cases=$(BUILD)/unit/fdts/cases.list \
	  +verilator+coverage+file+$(COV_DIR)/fdts/dat/fdts.dat > $(COV_DIR)/fdts/test.log 2>&1
	grep -q '^fdts unit: PASS' $(COV_DIR)/fdts/test.log
	test -s $(COV_DIR)/fdts/dat/fdts.dat

# MERGE AND REPORT
coverage: cov-top $(addprefix cov-,$(COV_UNITS))
	@test -n "$$(ls $(COV_DIR)/top/dat/*.dat 2>/dev/null)" || { echo "coverage: no top-level counters"; exit 1; }
	@echo "coverage: counters of $$(ls $(COV_DIR)/top/dat/*.dat | wc -l) top-level tests and the units: $(or $(COV_UNITS),none)"
	verilator_coverage --write $(COV_DIR)/merged.dat $(wildcard $(COV_DIR)/top/dat/*.dat) \
	  $(foreach unit,$(COV_UNITS),$(wildcard $(COV_DIR)/$(unit)/dat/*.dat))
	$(COV_REPORT) filter --files $(SIM_LIST) --exclusions dv/cov/exclusions.txt \
	  --out-rtl $(COV_DIR)/rtl_points.dat --out-excluded $(COV_DIR)/excluded.dat \
	  --out-cover $(COV_DIR)/cover.dat $(COV_DIR)/merged.dat
	verilator_coverage --write $(COV_DIR)/rtl.dat $(COV_DIR)/rtl_points.dat
	verilator_coverage --write-info $(COV_DIR)/rtl.info $(COV_DIR)/rtl.dat
	rm -rf $(COV_DIR)/annotate
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-all $(COV_DIR)/rtl.dat > /dev/null
	$(COV_REPORT) report --files $(SIM_LIST) --info $(COV_DIR)/rtl.info --rtl-dat $(COV_DIR)/rtl.dat \
	  --excluded-dat $(COV_DIR)/excluded.dat --cover-dat $(COV_DIR)/cover.dat --sva dv/sva \
	  --target $(COV_TARGET) --known-unmet "$(COV_KNOWN_UNMET)" \
	  --out $(COV_DIR)/report.txt --uncovered $(COV_DIR)/uncovered.txt
