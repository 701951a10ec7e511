VERILATOR ?= verilator
SLANG ?= slang
BUILD ?= build

MEM_BUILD := $(BUILD)/mem
MEM_SEED ?= 1
MEM_RTL_F := rtl/fth_mem.f
MEM_SIM_F := rtl/fth_mem_sim.f
MEM_TB := dv/tb/mem/tb_mem_pkg.sv dv/tb/mem/tb_mem_ram_bench.sv dv/tb/mem/tb_mem_par_bench.sv \
	dv/tb/mem/tb_mem.sv
MEM_SRCS := $(shell cat $(MEM_RTL_F) $(MEM_SIM_F)) $(MEM_TB)
MEM_TOPS := fth_ram_sp fth_ram_1r1w fth_flop_par

# Flops start from random values, so nothing can lean on a zero start.
MEM_VFLAGS := --binary --timing --assert -Wall -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
MEM_RUN_FLAGS := +verilator+seed+$(MEM_SEED) +verilator+rand+reset+2

.PHONY: test-mem build-mem lint-mem

build-mem: $(MEM_BUILD)/Vtb_mem

test-mem: $(MEM_BUILD)/Vtb_mem
	$(MEM_BUILD)/Vtb_mem $(MEM_RUN_FLAGS)

$(MEM_BUILD)/Vtb_mem: $(MEM_SRCS) $(MEM_RTL_F) $(MEM_SIM_F) dv/tb/mem/mem.mk
	$(VERILATOR) $(MEM_VFLAGS) -f $(MEM_RTL_F) -f $(MEM_SIM_F) $(MEM_TB) \
		--top-module tb_mem --Mdir $(MEM_BUILD) -o Vtb_mem

lint-mem:
	for top in $(MEM_TOPS); do \
		$(VERILATOR) --lint-only -Wall -f $(MEM_RTL_F) --top-module $$top || exit 1; \
		$(SLANG) -q -f $(MEM_RTL_F) --top $$top || exit 1; \
	done
	$(SLANG) -q --timescale 1ns/1ps -f $(MEM_RTL_F) -f $(MEM_SIM_F) $(MEM_TB) --top tb_mem
