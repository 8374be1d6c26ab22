# TENTATIVE DETECTOR PROOFS
# Every proof instantiates the lane and the context-offset block with a table
# that the model writes into $(BUILD) at run time, and covers every sample
# triple in all eight contexts. The lane holds one register stage, so each
# proof is a complete k-induction at depth 2 (smtbmc with bitwuzla). Samples
# are 4 bits wide (task w4), 6 bits for the default table (task w6).
FDTS_FORMAL_DIR := $(BUILD)/formal/fdts
FDTS_FORMAL_MODEL := python3 dv/model/fdts_tables.py
FDTS_FORMAL_SOURCES := rtl/include/crb_defs.vh rtl/crb_fdts_lane.v rtl/crb_fdts_ctx_offset.v \
	dv/formal/fdts/crb_fdts_nearest.sv
FDTS_MODEL_SOURCES := $(wildcard dv/model/*.py)

# Tables: target, model flags and sample width (task of the .sby file).
# The random targets were drawn once from small integers and are kept fixed.
FDTS_PROOFS := ch1 ch2_rll rand3_a rand3_b rand4_a rand4_b full
fdts_proof_target_ch1 := 10,4,-1
fdts_proof_task_ch1 := w4
fdts_proof_target_ch2_rll := 3,6,3
fdts_proof_flags_ch2_rll := --rll
fdts_proof_task_ch2_rll := w4
fdts_proof_target_rand3_a := 2,0,3
fdts_proof_task_rand3_a := w4
fdts_proof_target_rand3_b := 9,5,-4
fdts_proof_task_rand3_b := w4
fdts_proof_target_rand4_a := 4,4,4,3
fdts_proof_task_rand4_a := w4
fdts_proof_target_rand4_b := 7,4,3,2
fdts_proof_task_rand4_b := w4
fdts_proof_target_full := 32,13,-3,0
fdts_proof_task_full := w6

FORMAL_TARGETS += formal-fdts

.PHONY: formal-fdts formal-fdts-sweep $(addprefix formal-fdts-,$(FDTS_PROOFS))

formal-fdts: $(addprefix formal-fdts-,$(FDTS_PROOFS)) formal-fdts-sweep

$(FDTS_FORMAL_DIR)/tables/%.vh: $(FDTS_MODEL_SOURCES) dv/formal/fdts/fdts_formal.mk
	@mkdir -p $(@D)
	$(FDTS_FORMAL_MODEL) --target $(fdts_proof_target_$*) $(fdts_proof_flags_$*) \
		--emit-vh $@ --prefix FT

# sby exits non-zero on FAIL, ERROR, UNKNOWN or TIMEOUT; the status file must
# also read PASS.
$(addprefix formal-fdts-,$(FDTS_PROOFS)): formal-fdts-%: $(FDTS_FORMAL_DIR)/tables/%.vh \
		dv/formal/fdts/crb_fdts_lane_nn.sby dv/formal/fdts/crb_fdts_lane_nn.sv $(FDTS_FORMAL_SOURCES)
	FDTS_FORMAL_TABLE=$(abspath $<) sby -f --prefix $(FDTS_FORMAL_DIR)/$* \
		dv/formal/fdts/crb_fdts_lane_nn.sby $(fdts_proof_task_$*) > $(FDTS_FORMAL_DIR)/$*.log 2>&1 \
		|| { tail -20 $(FDTS_FORMAL_DIR)/$*.log; exit 1; }
	grep -q '^PASS' $(FDTS_FORMAL_DIR)/$*_$(fdts_proof_task_$*)/status
	@echo "formal-fdts $*: target $(fdts_proof_target_$*) $(fdts_proof_flags_$*) $(fdts_proof_task_$*): PASS"

# SIMULATION OF THE SAME PROPERTY
# The bound checker's concurrent assertion runs in Verilator over every 4-bit
# sample triple, for every proof table, in one build.
FDTS_SWEEP_DIR := $(FDTS_FORMAL_DIR)/sweep
FDTS_SWEEP_TABLES := $(foreach proof,$(FDTS_PROOFS),$(FDTS_SWEEP_DIR)/tables/$(proof).vh)

$(FDTS_SWEEP_DIR)/tables/%.vh: $(FDTS_MODEL_SOURCES) dv/formal/fdts/fdts_formal.mk
	@mkdir -p $(@D)
	$(FDTS_FORMAL_MODEL) --target $(fdts_proof_target_$*) $(fdts_proof_flags_$*) \
		--emit-vh $@ --prefix FT_$(shell echo $* | tr a-z A-Z)

$(FDTS_SWEEP_DIR)/fdts_sweep_tables.svh: $(FDTS_SWEEP_TABLES)
	cat $^ > $@

$(FDTS_SWEEP_DIR)/fdts_sweep_list.svh: $(FDTS_SWEEP_TABLES)
	printf '`FDTS_SWEEP(FT_%s)\n' $(shell echo $(FDTS_PROOFS) | tr a-z A-Z) > $@

# The shared lint configuration waives the include's unused CRB_ widths.
$(FDTS_SWEEP_DIR)/obj/Vcrb_fdts_lane_sweep: $(FDTS_SWEEP_DIR)/fdts_sweep_tables.svh \
		$(FDTS_SWEEP_DIR)/fdts_sweep_list.svh dv/formal/fdts/crb_fdts_lane_sweep.sv \
		dv/sva/crb_fdts_sva.sv $(FDTS_FORMAL_SOURCES)
	verilator --binary --timing --assert -Wall $(wildcard dv/lint/crb_rdc.vlt) \
		--x-initial unique --x-assign unique $(VERILATOR_BUILD) \
		-Irtl/include -I$(FDTS_SWEEP_DIR) -Idv/formal/fdts \
		--top-module crb_fdts_lane_sweep --Mdir $(FDTS_SWEEP_DIR)/obj \
		rtl/crb_fdts_lane.v rtl/crb_fdts_ctx_offset.v dv/formal/fdts/crb_fdts_nearest.sv dv/sva/crb_fdts_sva.sv dv/formal/fdts/crb_fdts_lane_sweep.sv

formal-fdts-sweep: $(FDTS_SWEEP_DIR)/obj/Vcrb_fdts_lane_sweep
	$< +verilator+rand+reset+2 +verilator+seed+7 | tee $(FDTS_SWEEP_DIR)/sweep.log
	grep -q '^fdts lane sweep: PASS' $(FDTS_SWEEP_DIR)/sweep.log
