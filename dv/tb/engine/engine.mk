VERILATOR ?= verilator
BUILD ?= build
ENGINE_SEED ?= 1
ENGINE_TEST ?= all

ENGINE_BUILD ?= $(BUILD)/engine
ENGINE_BIN := $(ENGINE_BUILD)/tb_engine
ENGINE_DUT_FILES ?= -f rtl/fth_engine.f -f rtl/fth_mem_sim.f
ENGINE_EXTRA_SOURCES ?=
ENGINE_EXTRA_FLAGS ?=
ENGINE_TB := \
	dv/model/fth_model_pkg.sv \
	dv/model/fth_model_dec_pkg.sv \
	dv/tb/engine/tb_engine_if.sv \
	dv/tb/engine/tb_engine_pkg.sv \
	dv/tb/engine/tb_engine.sv
ENGINE_DEPS := $(ENGINE_TB) $(wildcard dv/model/*.svh dv/tb/engine/*.svh rtl/*.f rtl/*/*.sv rtl/*/*/*.sv)

# Unique X values let +verilator+rand+reset+2 randomize every register at start.
ENGINE_FLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 \
	--top-module tb_engine \
	--timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	+incdir+dv/model +incdir+dv/tb/engine \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	-o ../tb_engine

.PHONY: test-engine build-engine test-engine_proof build-engine_proof

test-engine: $(ENGINE_BIN)
	$(ENGINE_BIN) +seed=$(ENGINE_SEED) +test=$(ENGINE_TEST) +verilator+seed+$(ENGINE_SEED) +verilator+rand+reset+2

build-engine: $(ENGINE_BIN)

$(ENGINE_BIN): $(ENGINE_DEPS)
	@mkdir -p $(ENGINE_BUILD)
	$(VERILATOR) $(ENGINE_FLAGS) --Mdir $(ENGINE_BUILD)/obj $(ENGINE_EXTRA_FLAGS) \
	  $(ENGINE_DUT_FILES) $(ENGINE_TB) $(ENGINE_EXTRA_SOURCES)

# PROOF SIZE
# List size 4 and N = 16, from the FTH_PROOF_SIZE block of fth_pkg, built apart.
ENGINE_PROOF_BUILD ?= $(BUILD)/engine_proof
ENGINE_PROOF_BIN := $(ENGINE_PROOF_BUILD)/tb_engine
ENGINE_PROOF_TEST ?= all
ENGINE_PROOF_SOURCES ?= dv/formal/fth_pe_ptr_check.sv dv/formal/fth_pe_ptr_bind.sv \
	dv/formal/fth_pe_beat_check.sv dv/formal/fth_pe_frame_bind.sv

test-engine_proof: $(ENGINE_PROOF_BIN)
	$(ENGINE_PROOF_BIN) +seed=$(ENGINE_SEED) +test=$(ENGINE_PROOF_TEST) +verilator+seed+$(ENGINE_SEED) +verilator+rand+reset+2

build-engine_proof: $(ENGINE_PROOF_BIN)

$(ENGINE_PROOF_BIN): $(ENGINE_DEPS) $(ENGINE_PROOF_SOURCES)
	@mkdir -p $(ENGINE_PROOF_BUILD)
	$(VERILATOR) $(ENGINE_FLAGS) --Mdir $(ENGINE_PROOF_BUILD)/obj +define+FTH_PROOF_SIZE \
	  $(ENGINE_DUT_FILES) $(ENGINE_TB) $(ENGINE_PROOF_SOURCES)
