VERILATOR ?= verilator
BUILD ?= build

MODEL_BUILD := $(BUILD)/model
MODEL_BIN := $(MODEL_BUILD)/tb_model_dec
MODEL_SOURCES := \
	rtl/pkg/fth_pkg.sv \
	rtl/pkg/fth_tables_pkg.sv \
	dv/model/fth_model_pkg.sv \
	dv/model/fth_model_dec_pkg.sv \
	dv/tb/model/tb_model_dec.sv
MODEL_DEPS := $(MODEL_SOURCES) $(wildcard dv/model/*.svh dv/tb/model/*.svh)

MODEL_FLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 \
	--top-module tb_model_dec \
	+incdir+dv/model +incdir+dv/tb/model \
	-CFLAGS -O1 \
	--Mdir $(MODEL_BUILD)/obj \
	-o ../tb_model_dec

.PHONY: model model-build

model: $(MODEL_BIN)
	$(MODEL_BIN) +cases=dv/tests/cases

model-build: $(MODEL_BIN)

$(MODEL_BIN): $(MODEL_DEPS)
	@mkdir -p $(MODEL_BUILD)
	$(VERILATOR) $(MODEL_FLAGS) $(MODEL_SOURCES)

# PROOF SIZE
MODEL_PROOF_SEED ?= 1
MODEL_PROOF_BUILD := $(BUILD)/model_proof
MODEL_PROOF_BIN := $(MODEL_PROOF_BUILD)/tb_model_proof
MODEL_PROOF_SOURCES := $(filter-out dv/tb/model/tb_model_dec.sv,$(MODEL_SOURCES)) \
	dv/tb/model/tb_model_proof.sv

MODEL_PROOF_FLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 \
	+define+FTH_PROOF_SIZE \
	--top-module tb_model_proof \
	+incdir+dv/model +incdir+dv/tb/model \
	-CFLAGS -O1 \
	--Mdir $(MODEL_PROOF_BUILD)/obj \
	-o ../tb_model_proof

.PHONY: model_proof test-model_proof build-model_proof

model_proof: $(MODEL_PROOF_BIN)
	$(MODEL_PROOF_BIN) +verilator+seed+$(MODEL_PROOF_SEED)

test-model_proof: model_proof

build-model_proof: $(MODEL_PROOF_BIN)

$(MODEL_PROOF_BIN): $(MODEL_PROOF_SOURCES) $(wildcard dv/model/*.svh dv/tb/model/*.svh)
	@mkdir -p $(MODEL_PROOF_BUILD)
	$(VERILATOR) $(MODEL_PROOF_FLAGS) $(MODEL_PROOF_SOURCES)
