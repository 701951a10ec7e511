VERILATOR ?= verilator
BUILD ?= build

RAS_BUILD := $(BUILD)/ras
RAS_SEED ?= 1
RAS_RTL_F := rtl/fth_ras.f
RAS_TB := dv/tb/ras/tb_ras.sv
RAS_SRCS := $(shell cat $(RAS_RTL_F)) $(RAS_TB)

RAS_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-ras build-ras

test-ras: $(RAS_BUILD)/Vtb_ras
	$(RAS_BUILD)/Vtb_ras +seed=$(RAS_SEED) +verilator+seed+$(RAS_SEED) +verilator+rand+reset+2

build-ras: $(RAS_BUILD)/Vtb_ras

$(RAS_BUILD)/Vtb_ras: $(RAS_SRCS) $(RAS_RTL_F) dv/tb/ras/ras.mk
	$(VERILATOR) $(RAS_VFLAGS) -f $(RAS_RTL_F) $(RAS_TB) \
		--top-module tb_ras --Mdir $(RAS_BUILD) -o Vtb_ras
