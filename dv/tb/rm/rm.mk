VERILATOR ?= verilator
BUILD ?= build

RM_BUILD := $(BUILD)/rm
RM_SEEDS ?= 1 2
RM_RTL_F := rtl/fth_rm.f
RM_MODEL := dv/model/fth_model_pkg.sv
RM_TB := dv/tb/rm/tb_rm_pkg.sv dv/tb/rm/tb_rm.sv
RM_DEPS := $(shell cat $(RM_RTL_F) rtl/fth_mem.f rtl/fth_mem_sim.f | grep -v '^-') \
	$(wildcard dv/model/*.svh) $(RM_MODEL) $(RM_TB) dv/tb/rm/waivers.vlt dv/tb/rm/rm.mk \
	dv/tests/cases/uci_vectors.txt

# C++ stays at -O1 and never uses -march=native.
RM_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique +incdir+dv/model \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-rm test-rm_time build-rm

build-rm: $(RM_BUILD)/Vtb_rm

# Each seed runs the main list, then the i_now wrap and long idle cases alone
test-rm: $(RM_BUILD)/Vtb_rm
	for seed in $(RM_SEEDS); do \
	  $(RM_BUILD)/Vtb_rm +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +vectors_dir=dv/tests/cases || exit 1; \
	  $(RM_BUILD)/Vtb_rm +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +vectors_dir=dv/tests/cases +time_only || exit 1; \
	done

test-rm_time: $(RM_BUILD)/Vtb_rm
	for seed in $(RM_SEEDS); do \
	  $(RM_BUILD)/Vtb_rm +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +vectors_dir=dv/tests/cases +time_only || exit 1; \
	done

$(RM_BUILD)/Vtb_rm: $(RM_DEPS)
	@mkdir -p $(RM_BUILD)
	$(VERILATOR) $(RM_VFLAGS) dv/tb/rm/waivers.vlt -f $(RM_RTL_F) -f rtl/fth_mem_sim.f \
		$(RM_MODEL) $(RM_TB) --top-module tb_rm --Mdir $(RM_BUILD) -o Vtb_rm
