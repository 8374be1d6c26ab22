# LAYOUT
# Each unit runs the flow in a folder of its own under PNR_WORK, and the
# report check reads that run's reports. make pnr lays out every unit that
# crb_rdc instantiates (crb_vit and crb_fdts at the sizes set in
# syn/config.mk), and make pnr-<unit> lays out one.
PNR_UNIT_LIST := crb_regs crb_vit crb_itp crb_tr crb_frc crb_sfe crb_sync crb_ram_sp crb_reset_sync crb_eq crb_fdts
PNR_WORK ?= $(abspath $(BUILD))/pnr
PNR_FLOW_ARGS ?=

# The table takes a summary only from a run of this tree's files with these
# settings, recorded in inputs.txt before the flow starts.
PNR_SETTINGS = FLOW_HOME=$(FLOW_HOME) CRB_VIT_ENGINES=$(CRB_VIT_ENGINES) CRB_FDTS_LANES=$(CRB_FDTS_LANES) \
  PNR_FLOW_ARGS=$(PNR_FLOW_ARGS)
PNR_TABLE = python3 tools/pnr_units.py table --work $(PNR_WORK) --file-list $(SYN_LIST) --settings "$(PNR_SETTINGS)"

# UNIT SIZE
# The sizes of syn/config.mk are the least that make pnr lays out, so a
# smaller crb_vit or crb_fdts from the command line or the environment fails.
PNR_SIZE_CHECK = \
  if [ -n "$(CRB_VIT_ENGINES)" ] && ! [ "$(CRB_VIT_ENGINES)" -ge 1 ] 2>/dev/null; then \
    echo "pnr: CRB_VIT_ENGINES=$(CRB_VIT_ENGINES) is below the one engine laid out"; exit 1; fi; \
  if [ -n "$(CRB_FDTS_LANES)" ] && ! [ "$(CRB_FDTS_LANES)" -ge 2 ] 2>/dev/null; then \
    echo "pnr: CRB_FDTS_LANES=$(CRB_FDTS_LANES) is below the two lanes laid out"; exit 1; fi

# The flow's make is called through a variable of its own, because make
# runs a line that names MAKE even under -n, and make -n pnr must only
# print the layouts.
PNR_FLOW_MAKE = $(MAKE)

# LARGE UNITS
# crb_eq (61,000 cells, 15 GiB peak) and crb_fdts at two lanes (58,000
# cells, estimated at 17 GiB) each take most of a 24 GiB machine, so they
# run one at a time after the others, alone and with every core.
PNR_LARGE_UNITS := crb_eq crb_fdts
PNR_PEAK_GIB_crb_eq := 15
PNR_PEAK_GIB_crb_fdts := 17
PNR_PARALLEL_UNITS := $(filter-out $(PNR_LARGE_UNITS),$(PNR_UNIT_LIST))

# JOB SIZING
# The other units run side by side, each counted at 12 GiB. With three
# threads the detailed route of crb_regs passed 9.7 GiB, and that of crb_vit
# was killed for lack of memory at 9.3 GiB, and more threads take more.
# There is no swap to fall back on, so 2 GiB is left to the system.
# PNR_CORES and PNR_MEMORY_GIB default to this machine and can be lowered
# to leave room for other work. PNR_JOBS and NUM_CORES, if given, replace
# the derived job count and the cores of every layout.
PNR_PARALLEL_PEAK_GIB := 12
PNR_RESERVE_GIB := 2
PNR_CORES ?= $(shell nproc)
PNR_MEMORY_GIB ?= $(shell awk '/^MemTotal:/ { print int($$2 / 1048576) }' /proc/meminfo)
PNR_USABLE_GIB = $(shell echo $$(( $(PNR_MEMORY_GIB) - $(PNR_RESERVE_GIB) )))
PNR_JOBS ?= $(shell jobs=$$(( $(PNR_USABLE_GIB) / $(PNR_PARALLEL_PEAK_GIB) )); \
  [ $$jobs -gt $(PNR_CORES) ] && jobs=$(PNR_CORES); [ $$jobs -lt 1 ] && jobs=1; echo $$jobs)
NUM_CORES ?= $(shell cores=$$(( $(PNR_CORES) / $(PNR_JOBS) )); [ $$cores -lt 1 ] && cores=1; echo $$cores)
PNR_LARGE_CORES = $(if $(filter file,$(origin NUM_CORES)),$(PNR_CORES),$(NUM_CORES))
pnr_cores = $(if $(filter $(1),$(PNR_LARGE_UNITS)),$(PNR_LARGE_CORES),$(NUM_CORES))

.PHONY: pnr pnr-plan $(addprefix pnr-,$(PNR_UNIT_LIST))

# PLAN
# The unit check reads the top's instances, so a unit added to crb_rdc
# fails make pnr until it is listed here.
pnr-plan:
	@$(PNR_SIZE_CHECK)
	@python3 tools/pnr_units.py check --top $(TOP) --top-file rtl/$(TOP).v --file-list $(SYN_LIST) \
	  $(PNR_UNIT_LIST)
	@if ! [ "$(PNR_CORES)" -ge 1 ] 2>/dev/null || ! [ "$(PNR_MEMORY_GIB)" -ge 1 ] 2>/dev/null; then \
	  echo "pnr: cannot read the core count or memory, give PNR_CORES and PNR_MEMORY_GIB"; exit 1; fi
	@echo "pnr: $(PNR_CORES) cores and $(PNR_MEMORY_GIB) GiB, $(PNR_RESERVE_GIB) GiB of it left to the system"
	@echo "pnr: $(PNR_PARALLEL_UNITS) run $(PNR_JOBS) at a time with NUM_CORES=$(NUM_CORES)"
	@echo "pnr: then $(PNR_LARGE_UNITS) run one at a time with NUM_CORES=$(PNR_LARGE_CORES)"
	@if [ $$(( $(PNR_JOBS) * $(PNR_PARALLEL_PEAK_GIB) )) -gt $(PNR_USABLE_GIB) ]; then \
	  echo "pnr: warning, $(PNR_JOBS) jobs can peak at $$(( $(PNR_JOBS) * $(PNR_PARALLEL_PEAK_GIB) )) GiB, more than the $(PNR_USABLE_GIB) GiB usable"; fi
	@$(foreach unit,$(PNR_LARGE_UNITS),if [ $(PNR_PEAK_GIB_$(unit)) -gt $(PNR_USABLE_GIB) ]; then \
	  echo "pnr: warning, $(unit) needs about $(PNR_PEAK_GIB_$(unit)) GiB, more than the $(PNR_USABLE_GIB) GiB usable, and can be killed for lack of memory"; fi;) true

# RUN
# Every unit runs even when another fails, and the table at the end fails
# make pnr unless every unit has a summary that ends in PASS. Summaries and
# logs of earlier runs are removed first, so none of them shows in the table.
pnr: pnr-plan
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; fi
	rm -f $(foreach unit,$(PNR_UNIT_LIST),$(PNR_WORK)/$(unit)/summary.txt $(PNR_WORK)/$(unit)/flow.log)
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_PARALLEL_UNITS))
	-$(MAKE) --no-print-directory -k -j1 $(addprefix pnr-,$(PNR_LARGE_UNITS))
	@$(PNR_TABLE) $(PNR_UNIT_LIST)

# Each layout starts in an empty folder, because the flow's make does not
# read the include files, the config or the make variables as inputs and
# would keep the stages of an earlier run.
$(addprefix pnr-,$(PNR_UNIT_LIST)): pnr-%:
	@if [ -z "$(strip $(PNR_WORK))" ]; then echo "pnr: PNR_WORK is empty"; exit 1; fi
	rm -rf $(PNR_WORK)/$*
	mkdir -p $(PNR_WORK)/$*
	python3 tools/pnr_units.py inputs --file-list $(SYN_LIST) --settings "$(PNR_SETTINGS)" > $(PNR_WORK)/$*/inputs.txt
	@$(PNR_SIZE_CHECK)
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; fi
	cd $(PNR_WORK)/$* && /usr/bin/time -v $(PNR_FLOW_MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) CRB_UNIT=$* NUM_CORES=$(call pnr_cores,$*) \
	  $(PNR_FLOW_ARGS) > flow.log 2>&1 || { tail -40 flow.log; exit 1; }
	python3 tools/pnr_report.py $* $(PNR_WORK)/$* | tee $(PNR_WORK)/$*/summary.txt
	@$(PNR_TABLE) $*
