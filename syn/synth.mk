# SYNTHESIS
# The flow's synthesis step runs in $(BUILD)/syn, outside the source tree,
# then OpenSTA times the netlist at the slow corner. The folder is emptied
# first, because the flow's make does not read the include files, the
# config or the make variables as inputs and would keep an older netlist.
SYN_WORK := $(abspath $(BUILD))/syn
SYN_RESULTS := $(SYN_WORK)/results/asap7/crb_rdc/base
SYN_REPORTS := $(SYN_WORK)/reports/asap7/crb_rdc/base
SYN_JOBS ?= 2

# The flow's make is called through a variable of its own, because make
# runs a line that names MAKE even under -n, and make -n synth must only
# print the steps.
SYN_FLOW_MAKE = $(MAKE)

.PHONY: synth
synth:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; fi
	rm -rf $(SYN_WORK)
	mkdir -p $(SYN_WORK)
	cd $(SYN_WORK) && $(SYN_FLOW_MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  NUM_CORES=$(SYN_JOBS) synth 2>&1 | tee $(SYN_WORK)/flow.log
	CRB_STA_LIBS="$$(cd $(SYN_WORK) && $(SYN_FLOW_MAKE) -s -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath syn/config.mk) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  CRB_STA_NETLIST=$(SYN_RESULTS)/1_2_yosys.v CRB_STA_SDC=$(abspath syn/crb_rdc.sdc) \
	  sta -no_init -exit syn/sta.tcl 2>&1 | tee $(SYN_WORK)/sta.rpt
	python3 tools/syn_report.py $(SYN_REPORT_ARGS) $(SYN_REPORTS)/synth_stat.txt $(SYN_WORK)/sta.rpt | tee $(SYN_WORK)/summary.txt
