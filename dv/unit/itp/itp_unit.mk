# REPLAY INTERPOLATOR UNIT TEST
# The driver builds the stimulus and takes every expected beat from the
# reference model (dv/model/itp_model.py); one Verilator build replays all
# cases with the bound checker on.
ITP_UNIT_DIR := $(BUILD)/unit/itp
ITP_UNIT_RTL := rtl/crb_itp.v
ITP_UNIT_SVA := $(wildcard dv/sva/crb_itp_sva.sv)
ITP_UNIT_BIND := $(if $(ITP_UNIT_SVA),dv/unit/itp/crb_itp_tb_bind.sv)
ITP_UNIT_SIM := $(ITP_UNIT_DIR)/obj/Vcrb_itp_tb

TEST_TARGETS += test-itp

.PHONY: test-itp

$(ITP_UNIT_DIR)/cases/cases.list: dv/unit/itp/itp_cases.py $(wildcard dv/model/itp_*.py) rtl/include/crb_itp_coef.vh
	python3 dv/unit/itp/itp_cases.py --out $(ITP_UNIT_DIR)/cases

# -Wno-SYNCASYNCNET: the bound checker samples rst_n in its disable iff
# clauses, which Verilator counts as a synchronous use of the asynchronous
# reset.
$(ITP_UNIT_SIM): dv/unit/itp/crb_itp_tb.sv $(ITP_UNIT_SVA) $(ITP_UNIT_BIND) $(ITP_UNIT_RTL) \
		rtl/include/crb_defs.vh rtl/include/crb_itp_coef.vh dv/unit/itp/itp_unit.mk
	mkdir -p $(ITP_UNIT_DIR)/obj
	verilator --binary --timing --assert -Wall -Wno-SYNCASYNCNET $(wildcard dv/lint/crb_rdc.vlt) \
		--x-initial unique --x-assign unique --build-jobs 2 \
		-Irtl/include --top-module crb_itp_tb --Mdir $(ITP_UNIT_DIR)/obj \
		$(ITP_UNIT_RTL) $(ITP_UNIT_SVA) $(ITP_UNIT_BIND) dv/unit/itp/crb_itp_tb.sv

test-itp: $(ITP_UNIT_SIM) $(ITP_UNIT_DIR)/cases/cases.list
	$< +verilator+rand+reset+2 +verilator+seed+17 +cases=$(ITP_UNIT_DIR)/cases/cases.list \
		| tee $(ITP_UNIT_DIR)/test.log
	grep -q '^itp unit: PASS' $(ITP_UNIT_DIR)/test.log
