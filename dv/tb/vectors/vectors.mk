VERILATOR ?= verilator
BUILD ?= build

TB_VECTORS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TB_VECTORS_ROOT := $(abspath $(TB_VECTORS_DIR)/../../..)
TB_VECTORS_OUT := $(BUILD)/vectors
TB_VECTORS_BIN := $(TB_VECTORS_OUT)/obj/Vtb_vectors

TB_VECTORS_SRCS := \
	$(TB_VECTORS_ROOT)/rtl/pkg/fth_pkg.sv \
	$(TB_VECTORS_ROOT)/rtl/pkg/fth_tables_pkg.sv \
	$(TB_VECTORS_ROOT)/dv/model/fth_model_pkg.sv \
	$(TB_VECTORS_ROOT)/dv/tb/vectors/tb_vectors.sv

TB_VECTORS_DEPS := $(TB_VECTORS_SRCS) \
	$(TB_VECTORS_ROOT)/dv/model/fth_model_code.svh \
	$(TB_VECTORS_ROOT)/dv/model/fth_model_enc.svh \
	$(TB_VECTORS_ROOT)/dv/model/fth_model_pbch.svh

# C++ stays at -O1 and never uses -march=native.
TB_VECTORS_FLAGS := --binary --assert -j 2 --output-groups 0 -O1 \
	--top-module tb_vectors \
	-I$(TB_VECTORS_ROOT)/dv/model \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"


.PHONY: tb_vectors tb_vectors_build build-vectors test-vectors

build-vectors: tb_vectors_build
test-vectors: tb_vectors

tb_vectors_build: $(TB_VECTORS_BIN)

$(TB_VECTORS_BIN): $(TB_VECTORS_DEPS)
	@mkdir -p $(TB_VECTORS_OUT)
	$(VERILATOR) $(TB_VECTORS_FLAGS) --Mdir $(TB_VECTORS_OUT)/obj $(TB_VECTORS_SRCS)

tb_vectors: $(TB_VECTORS_BIN)
	$(TB_VECTORS_BIN) +vectors_dir=$(TB_VECTORS_ROOT)/dv/tests/cases/
