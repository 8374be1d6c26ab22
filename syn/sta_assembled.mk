# ASSEMBLED TIMING
# The synthesized top is timed with every unit that has a full-size layout
# under PNR_WORK replaced by its routed netlist and parasitics. The other
# units stay as synthesized (SYN_NETLIST).
SYN_NETLIST ?= $(abspath $(BUILD))/syn/results/asap7/crb_rdc/base/1_2_yosys.v
STA_ROUTED_UNITS ?= crb_reset_sync crb_sync crb_sfe crb_tr crb_frc crb_ram_sp crb_itp crb_regs crb_eq
STA_WORK := $(abspath $(BUILD))/sta_assembled
STA_PATHS ?= 10
STA_FLOW_MAKE = $(MAKE)

.PHONY: sta-assembled

sta-assembled:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "sta-assembled: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; fi
	rm -rf $(STA_WORK)
	mkdir -p $(STA_WORK)/reports
	python3 tools/sta_assembled.py netlist --synth $(SYN_NETLIST) --pnr-work $(PNR_WORK) \
	  --routed-units "$(STA_ROUTED_UNITS)" --out-netlist $(STA_WORK)/crb_rdc.v \
	  --out-units $(STA_WORK)/units.txt | tee $(STA_WORK)/sources.txt
	cd $(STA_WORK) && $(STA_FLOW_MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  print-WC_LIB_FILES print-BC_LIB_FILES > libraries.txt
	CRB_STA_WC_LIBS="$$(sed -n 's/^WC_LIB_FILES: //p' $(STA_WORK)/libraries.txt)" \
	CRB_STA_BC_LIBS="$$(sed -n 's/^BC_LIB_FILES: //p' $(STA_WORK)/libraries.txt)" \
	CRB_STA_NETLIST=$(STA_WORK)/crb_rdc.v CRB_STA_UNITS=$(STA_WORK)/units.txt \
	CRB_STA_SDC=$(abspath syn/crb_rdc.sdc) CRB_STA_OUT=$(STA_WORK)/reports CRB_STA_PATHS=$(STA_PATHS) \
	  sta -no_init -exit syn/sta_assembled.tcl > $(STA_WORK)/sta.log 2>&1 || { tail -20 $(STA_WORK)/sta.log; exit 1; }
	python3 tools/sta_assembled.py report --dir $(STA_WORK)/reports --units $(STA_WORK)/units.txt \
	  --log $(STA_WORK)/sta.log | tee $(STA_WORK)/summary.txt
