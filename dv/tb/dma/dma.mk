VERILATOR ?= verilator
BUILD ?= build

DMA_BUILD := $(BUILD)/dma
DMA_SEED ?= 1
DMA_RTL_F := rtl/fth_top_units.f
DMA_TB := dv/tb/dma/tb_dma_if.sv dv/tb/dma/tb_dma.sv
DMA_INC := dv/tb/dma/tb_dma_mem.svh dv/tb/dma/tb_dma_agents.svh
DMA_SRCS := $(shell cat $(DMA_RTL_F)) $(DMA_TB) $(DMA_INC)

# No waivers. The RTL carries no timescale, so --timescale sets it for the
# whole build.
DMA_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique +incdir+dv/tb/dma \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-dma build-dma

test-dma: $(DMA_BUILD)/Vtb_dma
	$(DMA_BUILD)/Vtb_dma +seed=$(DMA_SEED) +verilator+seed+$(DMA_SEED) +verilator+rand+reset+2

build-dma: $(DMA_BUILD)/Vtb_dma

$(DMA_BUILD)/Vtb_dma: $(DMA_SRCS) $(DMA_RTL_F) dv/tb/dma/dma.mk
	$(VERILATOR) $(DMA_VFLAGS) -f $(DMA_RTL_F) $(DMA_TB) \
		--top-module tb_dma --Mdir $(DMA_BUILD) -o Vtb_dma
