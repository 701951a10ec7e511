VERILATOR ?= verilator
BUILD ?= build

PATH_BUILD := $(BUILD)/path
PATH_SEED ?= 1
PATH_RTL_F := rtl/fth_path_crc.f
PATH_TB := dv/tb/path/tb_path.sv
PATH_SRCS := $(shell cat $(PATH_RTL_F)) $(PATH_TB)

# Waivers
# TIMESCALEMOD: the RTL carries no timescale, the testbench takes it from --timescale
PATH_VFLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-path build-path test-path_proof build-path_proof

test-path: $(PATH_BUILD)/Vtb_path
	$(PATH_BUILD)/Vtb_path +seed=$(PATH_SEED) +verilator+seed+$(PATH_SEED) +verilator+rand+reset+2

build-path: $(PATH_BUILD)/Vtb_path

$(PATH_BUILD)/Vtb_path: $(PATH_SRCS) $(PATH_RTL_F) dv/tb/path/path.mk
	$(VERILATOR) $(PATH_VFLAGS) -f $(PATH_RTL_F) $(PATH_TB) \
		--top-module tb_path --Mdir $(PATH_BUILD) -o Vtb_path

# PROOF SIZE
# The same testbench at list size 4 and N = 16, in its own build folder.
PATH_PROOF_BUILD := $(BUILD)/path_proof
PATH_PROOF_SRCS := $(PATH_SRCS) rtl/pkg/fth_tables_pkg.sv

test-path_proof: $(PATH_PROOF_BUILD)/Vtb_path
	$(PATH_PROOF_BUILD)/Vtb_path +seed=$(PATH_SEED) +verilator+seed+$(PATH_SEED) +verilator+rand+reset+2

build-path_proof: $(PATH_PROOF_BUILD)/Vtb_path

$(PATH_PROOF_BUILD)/Vtb_path: $(PATH_PROOF_SRCS) $(PATH_RTL_F) dv/tb/path/path.mk
	$(VERILATOR) $(PATH_VFLAGS) +define+FTH_PROOF_SIZE -f $(PATH_RTL_F) rtl/pkg/fth_tables_pkg.sv \
		$(PATH_TB) --top-module tb_path --Mdir $(PATH_PROOF_BUILD) -o Vtb_path
