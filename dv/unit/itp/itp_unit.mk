# REPLAY INTERPOLATOR UNIT TEST
# Two case sets, both with every expected beat from the reference model
# (dv/model/itp_model.py): the driver here builds its own stimulus, and the
# model's vector writer adds the cases of its author. One Verilator build
# replays all of them with the bound checker on.
ITP_UNIT_DIR := $(BUILD)/unit/itp
ITP_UNIT_RTL := rtl/crb_itp.v
ITP_UNIT_SVA := dv/sva/crb_itp_sva.sv
ITP_UNIT_BIND := dv/sva/crb_itp_bind.sv
ITP_UNIT_SIM := $(ITP_UNIT_DIR)/obj/Vcrb_itp_tb

TEST_TARGETS += test-itp

.PHONY: test-itp

$(ITP_UNIT_DIR)/cases/cases.list: dv/unit/itp/itp_cases.py $(wildcard dv/model/itp_*.py) rtl/include/crb_itp_coef.vh
	python3 dv/unit/itp/itp_cases.py --out $(ITP_UNIT_DIR)/cases

$(ITP_UNIT_DIR)/model/cases.list: $(wildcard dv/model/itp_*.py) rtl/include/crb_itp_coef.vh
	rm -rf $(@D)
	python3 dv/model/itp_vectors.py --out $(@D) --coef rtl/include/crb_itp_coef.vh
	@test -n "$$(ls $(@D)/*.vec 2>/dev/null)" || { echo "itp: the model wrote no vectors"; exit 1; }
	for file in $(abspath $(@D))/*.vec; do echo "model_$$(basename $$file .vec) $$file"; done >$@

$(ITP_UNIT_DIR)/all.list: $(ITP_UNIT_DIR)/cases/cases.list $(ITP_UNIT_DIR)/model/cases.list
	cat $^ >$@

# -Wno-SYNCASYNCNET: the bound checker samples rst_n in its disable iff
# clauses, which Verilator counts as a synchronous use of the asynchronous
# reset.
$(ITP_UNIT_SIM): dv/unit/itp/crb_itp_tb.sv $(ITP_UNIT_SVA) $(ITP_UNIT_BIND) $(ITP_UNIT_RTL) \
		rtl/include/crb_defs.vh rtl/include/crb_itp_coef.vh dv/unit/itp/itp_unit.mk
	mkdir -p $(ITP_UNIT_DIR)/obj
	verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET $(wildcard dv/lint/crb_rdc.vlt) \
		--x-initial unique --x-assign unique $(VERILATOR_BUILD) \
		-Irtl/include --top-module crb_itp_tb --Mdir $(ITP_UNIT_DIR)/obj \
		$(ITP_UNIT_RTL) $(ITP_UNIT_SVA) $(ITP_UNIT_BIND) dv/unit/itp/crb_itp_tb.sv

CI_SHARED += $(ITP_UNIT_SIM) $(ITP_UNIT_DIR)/all.list

test-itp: $(ITP_UNIT_SIM) $(ITP_UNIT_DIR)/all.list
	$< +verilator+rand+reset+2 +verilator+seed+17 +cases=$(ITP_UNIT_DIR)/all.list \
		| tee $(ITP_UNIT_DIR)/test.log
	grep -q '^itp unit: PASS' $(ITP_UNIT_DIR)/test.log
