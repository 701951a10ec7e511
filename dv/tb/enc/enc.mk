VERILATOR ?= verilator
BUILD ?= build

ENC_BUILD := $(BUILD)/enc
ENC_SEEDS ?= 1 2
ENC_RTL_F := rtl/fth_enc.f
ENC_MODEL := dv/model/fth_model_pkg.sv
ENC_TB := dv/tb/enc/tb_enc_pkg.sv dv/tb/enc/tb_enc.sv
ENC_DEPS := $(shell cat $(ENC_RTL_F) rtl/fth_mem.f rtl/fth_mem_sim.f | grep -v '^-') \
	$(wildcard dv/model/*.svh) $(ENC_MODEL) $(ENC_TB) dv/tb/enc/enc.mk

# The RTL carries no timescale, so the testbench takes its own from
# --timescale, and unique X values let +verilator+rand+reset+2 randomize every
# register at start.
ENC_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique +incdir+dv/model \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-enc build-enc

build-enc: $(ENC_BUILD)/Vtb_enc

test-enc: $(ENC_BUILD)/Vtb_enc
	for seed in $(ENC_SEEDS); do \
	  $(ENC_BUILD)/Vtb_enc +verilator+seed+$$seed +verilator+rand+reset+2 || exit 1; \
	done

$(ENC_BUILD)/Vtb_enc: $(ENC_DEPS)
	@mkdir -p $(ENC_BUILD)
	$(VERILATOR) $(ENC_VFLAGS) -f $(ENC_RTL_F) -f rtl/fth_mem_sim.f \
		$(ENC_MODEL) $(ENC_TB) --top-module tb_enc --Mdir $(ENC_BUILD) -o Vtb_enc
