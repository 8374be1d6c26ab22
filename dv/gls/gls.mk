# GATE-LEVEL SIMULATION
# Icarus Verilog runs the synthesized netlist of make synth with the ASAP7
# cell models and a testbench model of the RAM macro, from unknown initial
# values. The same testbench runs on the RTL with the behavioral RAM bank.
# None of these targets is part of make ci.
.PHONY: gls-reset gls-sector gls-rtl-reset gls-rtl-sector

GLS_BUILD := $(BUILD)/gls
GLS_NETLIST ?= $(abspath $(BUILD))/syn/results/asap7/crb_rdc/base/1_2_yosys.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_BYTES ?= 64
GLS_STIM := $(GLS_BUILD)/stim-$(GLS_BYTES)
GLS_TB := dv/gls/tb_gls.v
GLS_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(SIM_LIST))

$(GLS_STIM)/stamp: dv/gls/gen_gls.py $(wildcard dv/model/*.py)
	mkdir -p $(GLS_STIM)
	python3 dv/gls/gen_gls.py --out $(GLS_STIM) --bytes $(GLS_BYTES)
	touch $@

$(GLS_BUILD)/rtl.vvp: $(GLS_TB) $(GLS_RTL) $(wildcard rtl/include/*.vh)
	mkdir -p $(GLS_BUILD)
	iverilog -g2012 -o $@ -I$(INC_DIR) -s tb_gls $(GLS_TB) $(GLS_RTL)

# A missing netlist drops out of the prerequisites and is reported as a FAIL
# by the recipe. The cell models have edge-sensitive ifnone paths that Icarus
# does not support, so those "sorry" lines are left out of the printed log.
$(GLS_BUILD)/net.vvp: $(GLS_TB) dv/gls/fakeram7_256x256.v $(wildcard $(GLS_NETLIST))
	mkdir -p $(GLS_BUILD)
	@if [ ! -f "$(GLS_NETLIST)" ]; then echo "GLS FAIL (no netlist at $(GLS_NETLIST))"; exit 1; fi
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(GLS_CELL_DIR)/empty.v" ]; then \
	  echo "GLS FAIL (no ASAP7 cell models under FLOW_HOME)"; exit 1; fi
	rm -f $@
	status=0; /usr/bin/time -v iverilog -g2012 -o $@ -s tb_gls $(GLS_TB) dv/gls/fakeram7_256x256.v \
	  $(GLS_NETLIST) $(GLS_CELLS) > $(GLS_BUILD)/net_compile.log 2>&1 || status=$$?; \
	  grep -v "sorry: ifnone with an edge-sensitive path" $(GLS_BUILD)/net_compile.log | tail -n 30; \
	  if [ $$status -ne 0 ] || [ ! -f $@ ]; then echo "GLS FAIL (netlist compile, log $(GLS_BUILD)/net_compile.log)"; exit 1; fi

# Each run passes only on a zero exit with its own PASS line. A crash, a
# missing line or a run past GLS_TIMEOUT seconds of wall time is a FAIL. The
# wall-time bound catches a netlist stuck inside one time step, which the
# testbench's clock budget cannot see, and the last progress line in the log
# tells a stuck run from a slow one.
GLS_TIMEOUT ?= 1800
GLS_PROGRESS ?= 100

define GLS_RUN
	rm -f $(GLS_BUILD)/$(1).log
	status=0; ( /usr/bin/time -v timeout --foreground --kill-after=60 $(GLS_TIMEOUT) vvp -n $(2) +test=$(3) \
	  +stim=$(GLS_STIM)/$(3).stim +progress=$(GLS_PROGRESS) ) > $(GLS_BUILD)/$(1).log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	    echo "GLS $(3) FAIL (no verdict within $(GLS_TIMEOUT) s of wall time)" >> $(GLS_BUILD)/$(1).log; \
	  fi; \
	  echo "exit status $$status" >> $(GLS_BUILD)/$(1).log
	grep -v "^\s*\(Command\|Average\|Exit\|File\|Involuntary\|Major\|Minor\|Page\|Signals\|Socket\|Swaps\|System\|Voluntary\|Percent\|Elapsed\|User\|Maximum\|Swap\)" \
	  $(GLS_BUILD)/$(1).log | tail -n 40 || true
	@grep -E "Elapsed|Maximum resident" $(GLS_BUILD)/$(1).log || true
	@if grep -q "^GLS $(3) PASS" $(GLS_BUILD)/$(1).log && grep -q "^exit status 0$$" $(GLS_BUILD)/$(1).log; then \
	  echo "$(1): PASS"; \
	else echo "$(1): FAIL (log $(GLS_BUILD)/$(1).log)"; exit 1; fi
endef

gls-rtl-reset: $(GLS_BUILD)/rtl.vvp $(GLS_STIM)/stamp
	$(call GLS_RUN,rtl_reset,$(GLS_BUILD)/rtl.vvp,reset)

gls-rtl-sector: $(GLS_BUILD)/rtl.vvp $(GLS_STIM)/stamp
	$(call GLS_RUN,rtl_sector,$(GLS_BUILD)/rtl.vvp,sector)

gls-reset: $(GLS_BUILD)/net.vvp $(GLS_STIM)/stamp
	$(call GLS_RUN,net_reset,$(GLS_BUILD)/net.vvp,reset)

gls-sector: $(GLS_BUILD)/net.vvp $(GLS_STIM)/stamp
	$(call GLS_RUN,net_sector,$(GLS_BUILD)/net.vvp,sector)
