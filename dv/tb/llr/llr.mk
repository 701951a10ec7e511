VERILATOR ?= verilator
BUILD ?= build

LLR_BUILD := $(BUILD)/llr
LLR_BIN := $(LLR_BUILD)/tb_llr
LLR_SEED ?= 1
LLR_RTL_F := rtl/fth_llr.f
LLR_SIM_F := rtl/fth_mem_sim.f
LLR_TB := \
	dv/model/fth_model_pkg.sv \
	dv/model/fth_model_dec_pkg.sv \
	dv/tb/llr/tb_llr_if.sv \
	dv/tb/llr/tb_llr_pkg.sv \
	dv/tb/llr/tb_llr.sv
LLR_DEPS := $(LLR_TB) $(LLR_RTL_F) $(LLR_SIM_F) dv/tb/llr/llr.mk \
	$(wildcard dv/tb/llr/*.svh dv/model/*.svh rtl/llr/*.sv rtl/pkg/*.sv rtl/mem/*.sv rtl/mem/sim/*.sv)

# The build needs no lint waiver. The RTL carries no timescale, so the
# testbench delays take theirs from --timescale, and unique X values let
# +verilator+rand+reset+2 randomize every register at start.
LLR_FLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 \
	--top-module tb_llr \
	--timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	+incdir+dv/model +incdir+dv/tb/llr \
	-CFLAGS -O0 \
	--Mdir $(LLR_BUILD)/obj \
	-o ../tb_llr

.PHONY: build-llr test-llr

build-llr: $(LLR_BIN)

test-llr: $(LLR_BIN)
	$(LLR_BIN) +seed=$(LLR_SEED) +verilator+seed+$(LLR_SEED) +verilator+rand+reset+2

$(LLR_BIN): $(LLR_DEPS)
	@mkdir -p $(LLR_BUILD)
	$(VERILATOR) $(LLR_FLAGS) -f $(LLR_RTL_F) -f $(LLR_SIM_F) $(LLR_TB)
