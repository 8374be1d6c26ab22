# LAYOUT
# Each unit runs the flow in a folder of its own under PNR_WORK, and the
# report check reads that run's reports. PNR_JOBS units run at a time.
# The equalizer is left out of make pnr, because its layout needs most of
# the machine's memory, so make pnr-crb_eq runs it alone. The FDTS unit
# does not elaborate below three lanes, where it is larger than the whole
# equalizer, so make pnr lays out its lane, lookahead chain and context
# offset at full size instead.
PNR_FDTS_PARTS := crb_fdts_lane crb_fdts_chain crb_fdts_ctx_offset
PNR_UNIT_LIST := crb_sync crb_vit crb_fdts $(PNR_FDTS_PARTS) crb_itp crb_sfe crb_tr crb_frc crb_ram_sp crb_regs crb_eq
PNR_UNITS ?= $(filter-out crb_eq crb_fdts,$(PNR_UNIT_LIST))
PNR_WORK ?= $(abspath $(BUILD))/pnr
PNR_JOBS ?= 1
NUM_CORES ?= 2
PNR_FLOW_ARGS ?=

.PHONY: pnr $(addprefix pnr-,$(PNR_UNIT_LIST))

pnr:
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNIT_LIST)): pnr-%:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; fi
	mkdir -p $(PNR_WORK)/$*
	rm -f $(PNR_WORK)/$*/summary.txt
	cd $(PNR_WORK)/$* && /usr/bin/time -v $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) CRB_UNIT=$* NUM_CORES=$(NUM_CORES) \
	  $(PNR_FLOW_ARGS) > flow.log 2>&1 || { tail -40 flow.log; exit 1; }
	python3 tools/pnr_report.py $* $(PNR_WORK)/$* | tee $(PNR_WORK)/$*/summary.txt
