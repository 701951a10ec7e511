VERILATOR ?= verilator
BUILD ?= build

FRZ_BUILD := $(BUILD)/frz
FRZ_SEEDS ?= 1 2
FRZ_RTL_F := rtl/fth_frz.f
FRZ_MODEL := dv/model/fth_model_pkg.sv dv/model/fth_model_dec_pkg.sv
FRZ_TB := dv/tb/frz/tb_frz_pkg.sv dv/tb/frz/tb_frz.sv
FRZ_DEPS := $(shell cat $(FRZ_RTL_F) rtl/fth_mem.f rtl/fth_mem_sim.f | grep -v '^-') \
	$(wildcard dv/model/*.svh) $(FRZ_MODEL) $(FRZ_TB) dv/tb/frz/waivers.vlt dv/tb/frz/frz.mk

# Waivers are in dv/tb/frz/waivers.vlt, each with its reason.
FRZ_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique +incdir+dv/model \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-frz build-frz

build-frz: $(FRZ_BUILD)/Vtb_frz

test-frz: $(FRZ_BUILD)/Vtb_frz
	for seed in $(FRZ_SEEDS); do \
	  $(FRZ_BUILD)/Vtb_frz +verilator+seed+$$seed +verilator+rand+reset+2 || exit 1; \
	done

$(FRZ_BUILD)/Vtb_frz: $(FRZ_DEPS)
	@mkdir -p $(FRZ_BUILD)
	$(VERILATOR) $(FRZ_VFLAGS) dv/tb/frz/waivers.vlt -f $(FRZ_RTL_F) -f rtl/fth_mem_sim.f \
		$(FRZ_MODEL) $(FRZ_TB) --top-module tb_frz --Mdir $(FRZ_BUILD) -o Vtb_frz
