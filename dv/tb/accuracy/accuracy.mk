VERILATOR ?= verilator
BUILD ?= build
PYTHON ?= python3

ACCURACY_BUILD := $(BUILD)/accuracy
ACCURACY_BIN := $(ACCURACY_BUILD)/tb_accuracy
ACCURACY_SOURCES := \
	rtl/pkg/fth_pkg.sv \
	rtl/pkg/fth_tables_pkg.sv \
	dv/model/fth_model_pkg.sv \
	dv/model/fth_model_dec_pkg.sv \
	dv/tb/accuracy/tb_accuracy.sv
ACCURACY_DEPS := $(ACCURACY_SOURCES) $(wildcard dv/model/*.svh)

# The harness decodes over a million frames a run, so it is built at -O2, never with
# -march=native.
ACCURACY_FLAGS := --binary --assert -j 2 \
	--top-module tb_accuracy \
	+incdir+dv/model \
	-CFLAGS -O2 \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	--Mdir $(ACCURACY_BUILD)/obj \
	-o ../tb_accuracy

ACCURACY_ARGS ?=

.PHONY: accuracy accuracy-build

accuracy: $(ACCURACY_BIN)
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 MKL_NUM_THREADS=1 \
	$(PYTHON) dv/scripts/accuracy.py --harness $(ACCURACY_BIN) \
	  --work $(ACCURACY_BUILD) $(ACCURACY_ARGS)

accuracy-build: $(ACCURACY_BIN)

$(ACCURACY_BIN): $(ACCURACY_DEPS)
	@mkdir -p $(ACCURACY_BUILD)
	$(VERILATOR) $(ACCURACY_FLAGS) $(ACCURACY_SOURCES)
