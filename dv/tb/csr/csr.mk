VERILATOR ?= verilator
BUILD ?= build

CSR_BUILD := $(BUILD)/csr
CSR_SEED ?= 1
CSR_RTL_F := rtl/fth_top_units.f
CSR_TB := rtl/top/fth_top_cnt.sv dv/tb/csr/tb_csr.sv
CSR_SRCS := $(shell cat $(CSR_RTL_F)) $(CSR_TB)

# No waivers. The RTL carries no timescale, so --timescale sets it for the
# whole build.
CSR_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-csr build-csr

test-csr: $(CSR_BUILD)/Vtb_csr
	$(CSR_BUILD)/Vtb_csr +seed=$(CSR_SEED) +verilator+seed+$(CSR_SEED) +verilator+rand+reset+2

build-csr: $(CSR_BUILD)/Vtb_csr

$(CSR_BUILD)/Vtb_csr: $(CSR_SRCS) $(CSR_RTL_F) dv/tb/csr/csr.mk
	$(VERILATOR) $(CSR_VFLAGS) -f $(CSR_RTL_F) $(CSR_TB) \
		--top-module tb_csr --Mdir $(CSR_BUILD) -o Vtb_csr
