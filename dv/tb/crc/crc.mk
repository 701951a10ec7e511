VERILATOR ?= verilator
BUILD ?= build

CRC_BUILD := $(BUILD)/crc
CRC_SEED ?= 1
CRC_RTL_F := rtl/fth_path_crc.f
CRC_TB := dv/tb/crc/tb_crc.sv
CRC_SRCS := $(shell cat $(CRC_RTL_F)) $(CRC_TB)

# Waivers
# TIMESCALEMOD: the RTL carries no timescale, the testbench takes it from --timescale
CRC_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-crc build-crc test-crc_proof build-crc_proof

test-crc: $(CRC_BUILD)/Vtb_crc
	$(CRC_BUILD)/Vtb_crc +seed=$(CRC_SEED) +verilator+seed+$(CRC_SEED) +verilator+rand+reset+2

build-crc: $(CRC_BUILD)/Vtb_crc

$(CRC_BUILD)/Vtb_crc: $(CRC_SRCS) $(CRC_RTL_F) dv/tb/crc/crc.mk
	$(VERILATOR) $(CRC_VFLAGS) -f $(CRC_RTL_F) $(CRC_TB) \
		--top-module tb_crc --Mdir $(CRC_BUILD) -o Vtb_crc

# PROOF SIZE
# The same testbench at list size 4 and N = 16, in its own build folder.
CRC_PROOF_BUILD := $(BUILD)/crc_proof
CRC_PROOF_SRCS := $(CRC_SRCS) rtl/pkg/fth_tables_pkg.sv

test-crc_proof: $(CRC_PROOF_BUILD)/Vtb_crc
	$(CRC_PROOF_BUILD)/Vtb_crc +seed=$(CRC_SEED) +verilator+seed+$(CRC_SEED) +verilator+rand+reset+2

build-crc_proof: $(CRC_PROOF_BUILD)/Vtb_crc

$(CRC_PROOF_BUILD)/Vtb_crc: $(CRC_PROOF_SRCS) $(CRC_RTL_F) dv/tb/crc/crc.mk
	$(VERILATOR) $(CRC_VFLAGS) +define+FTH_PROOF_SIZE -f $(CRC_RTL_F) rtl/pkg/fth_tables_pkg.sv \
		$(CRC_TB) --top-module tb_crc --Mdir $(CRC_PROOF_BUILD) -o Vtb_crc
