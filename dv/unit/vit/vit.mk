# VITERBI UNIT TESTBENCH
# One Verilator build serves the bit-exact cases and the BER sweep. The
# lint waivers of the shipped RTL come from dv/lint/crb_rdc.vlt, and the
# bound checkers of dv/sva/crb_vit_sva.sv are compiled in when present.
.PHONY: test-vit test-vit-ber
TEST_TARGETS += test-vit test-vit-ber

VIT_BUILD := $(BUILD)/vit
VIT_SIM := $(VIT_BUILD)/obj/Vtb_crb_vit
VIT_RTL := $(sort $(wildcard rtl/crb_vit*.v))
VIT_SVA := $(wildcard dv/sva/crb_vit_sva.sv dv/sva/crb_vit_engine_sva.sv)
VIT_TB := dv/unit/vit/tb_crb_vit.sv
VIT_FLAGS := --binary --timing --assert -Wall --x-initial unique --x-assign unique \
	$(VERILATOR_BUILD) -Irtl/include --top-module tb_crb_vit $(wildcard dv/lint/crb_rdc.vlt) \
	dv/unit/vit/tb_crb_vit.vlt

$(VIT_SIM): $(VIT_RTL) $(VIT_SVA) $(VIT_TB) rtl/include/crb_defs.vh dv/unit/vit/vit.mk \
		dv/unit/vit/tb_crb_vit.vlt
	@test -n "$(VIT_RTL)" || { echo "vit: no rtl/crb_vit*.v"; exit 1; }
	mkdir -p $(VIT_BUILD)
	verilator $(VIT_FLAGS) --Mdir $(VIT_BUILD)/obj $(VIT_RTL) $(VIT_SVA) $(VIT_TB)

CI_SHARED += $(VIT_SIM)

test-vit: $(VIT_SIM)
	python3 dv/unit/vit/vit_tests.py --sim $(VIT_SIM) --out $(VIT_BUILD)/cases

test-vit-ber: $(VIT_SIM)
	python3 dv/unit/vit/vit_ber.py --sim $(VIT_SIM) --out $(VIT_BUILD)/ber --table $(BUILD)/vit_ber.txt
