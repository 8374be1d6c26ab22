# TENTATIVE DETECTOR UNIT TEST
# The model writes a register image and a beat vector file per case into
# $(BUILD); one Verilator build replays every case in one run.
FDTS_UNIT_DIR := $(BUILD)/unit/fdts
FDTS_UNIT_MODEL := python3 dv/model/fdts_tables.py
FDTS_UNIT_MODEL_SOURCES := $(wildcard dv/model/*.py)
FDTS_UNIT_RTL := rtl/crb_fdts.v rtl/crb_fdts_lane.v rtl/crb_fdts_ctx_offset.v rtl/crb_fdts_chain.v

# Named cases: target, model flags (comma separated, - for none), samples,
# SNR in dB, seed, 1 for a mid-sector reset, and the least number of valid
# samples the testbench must check. ch1 is {1.0, 0.4, -0.1} and ch2 the
# code-constrained {1, 2, 1}.
FDTS_UNIT_NAMED := ch1 ch1_plane ch1_full_scale ch1_reset ch2 ch2_plane ch2_violate
fdts_unit_ch1 := 32,13,-3,0 - 24000 14 101 0 20000
fdts_unit_ch1_plane := 32,13,-3,0 --on-plane 8000 14 102 0 1
fdts_unit_ch1_full_scale := 32,13,-3,0 - 8000 0 103 0 1
fdts_unit_ch1_reset := 32,13,-3,0 - 4000 14 104 1 1
fdts_unit_ch2 := 16,32,16,0 --rll 24000 16 201 0 20000
fdts_unit_ch2_plane := 16,32,16,0 --rll,--on-plane 8000 16 202 0 1
fdts_unit_ch2_violate := 16,32,16,0 --rll,--code-violating 8000 16 203 0 1

# Random targets, drawn once with f0 in 12..48, later taps in -24..24, a
# nonzero last tap and |f0|+|f1|+|f2|+|f3| <= 127, then kept fixed.
FDTS_UNIT_RANDOM_TARGETS := \
	17,10,-18 30,0,11 30,-10,12 34,14,-24 22,10,-23 31,-9,-13 \
	42,11,-8 26,-14,7 16,-9,-17 47,-10,-10 20,-23,-22 28,7,-20 \
	24,-21,18,20 20,-8,24,-22 35,-8,-12,-4 21,5,-24,11 47,4,22,-9 40,-18,-17,-5 \
	19,-13,5,-7 31,5,-23,-10 39,-16,9,-2 37,10,-14,-2 18,10,-14,-2 48,-15,-22,22
FDTS_UNIT_RANDOM_COUNT := $(words $(FDTS_UNIT_RANDOM_TARGETS))
FDTS_UNIT_RANDOM := $(shell seq -f 'rand%02g' 1 $(FDTS_UNIT_RANDOM_COUNT))
$(foreach index,$(shell seq 1 $(FDTS_UNIT_RANDOM_COUNT)),$(eval \
	fdts_unit_$(word $(index),$(FDTS_UNIT_RANDOM)) := \
	$(word $(index),$(FDTS_UNIT_RANDOM_TARGETS)) - 21500 14 $(shell expr 300 + $(index)) 0 20000))

FDTS_UNIT_CASES := $(FDTS_UNIT_NAMED) $(FDTS_UNIT_RANDOM)
fdts_unit_comma := ,
fdts_unit_field = $(word $(2),$(fdts_unit_$(1)))
fdts_unit_flags = $(filter-out -,$(subst $(fdts_unit_comma), ,$(call fdts_unit_field,$(1),2)))

TEST_TARGETS += test-fdts

.PHONY: test-fdts

$(FDTS_UNIT_DIR)/cases/%.txt: $(FDTS_UNIT_MODEL_SOURCES) dv/unit/fdts/fdts_unit.mk
	@mkdir -p $(@D)
	$(FDTS_UNIT_MODEL) --target $(call fdts_unit_field,$*,1) $(call fdts_unit_flags,$*) \
		--samples $(call fdts_unit_field,$*,3) --snr-db $(call fdts_unit_field,$*,4) \
		--seed $(call fdts_unit_field,$*,5) \
		--emit-apb $(FDTS_UNIT_DIR)/cases/$*.apb --vectors $@

$(FDTS_UNIT_DIR)/cases.list: $(foreach name,$(FDTS_UNIT_CASES),$(FDTS_UNIT_DIR)/cases/$(name).txt)
	$(file >$@)$(foreach name,$(FDTS_UNIT_CASES),$(file >>$@,$(name) \
		$(abspath $(FDTS_UNIT_DIR))/cases/$(name).apb $(abspath $(FDTS_UNIT_DIR))/cases/$(name).txt \
		$(call fdts_unit_field,$(name),6) $(call fdts_unit_field,$(name),7)))
	@echo "wrote $@"

# The shared lint configuration waives the includes' unused CRB_ widths.
# -Wno-SYNCASYNCNET: the bound checker samples rst_n in its disable iff
# clauses, which Verilator counts as a synchronous use of the asynchronous
# reset.
$(FDTS_UNIT_DIR)/obj/Vcrb_fdts_tb: dv/unit/fdts/crb_fdts_tb.sv dv/sva/crb_fdts_sva.sv \
		dv/formal/fdts/crb_fdts_nearest.sv $(FDTS_UNIT_RTL) rtl/include/crb_defs.vh rtl/include/crb_regmap.vh
	mkdir -p $(FDTS_UNIT_DIR)/obj
	verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET $(wildcard dv/lint/crb_rdc.vlt) \
		--x-initial unique --x-assign unique $(VERILATOR_BUILD) \
		-Irtl/include --top-module crb_fdts_tb --Mdir $(FDTS_UNIT_DIR)/obj \
		$(FDTS_UNIT_RTL) dv/formal/fdts/crb_fdts_nearest.sv dv/sva/crb_fdts_sva.sv \
		dv/unit/fdts/crb_fdts_tb.sv

CI_SHARED += $(FDTS_UNIT_DIR)/obj/Vcrb_fdts_tb $(FDTS_UNIT_DIR)/cases.list

test-fdts: $(FDTS_UNIT_DIR)/obj/Vcrb_fdts_tb $(FDTS_UNIT_DIR)/cases.list
	$< +verilator+rand+reset+2 +verilator+seed+11 +cases=$(FDTS_UNIT_DIR)/cases.list \
		| tee $(FDTS_UNIT_DIR)/test.log
	grep -q '^fdts unit: PASS' $(FDTS_UNIT_DIR)/test.log
