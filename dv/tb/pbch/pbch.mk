VERILATOR ?= verilator
BUILD ?= build

PBCH_BUILD := $(BUILD)/pbch
PBCH_BIN := $(PBCH_BUILD)/tb_pbch
PBCH_SEEDS ?= 1 2
PBCH_RTL_F ?= rtl/fth_pbch.f
PBCH_SIM_F := rtl/fth_mem_sim.f
PBCH_TB := \
	rtl/pkg/fth_tables_pkg.sv \
	dv/model/fth_model_pkg.sv \
	dv/tb/pbch/tb_pbch_if.sv \
	dv/tb/pbch/tb_pbch_pkg.sv \
	dv/tb/pbch/tb_pbch.sv
PBCH_DEPS := $(PBCH_TB) $(PBCH_RTL_F) $(PBCH_SIM_F) dv/tb/pbch/pbch.mk \
	$(wildcard dv/tb/pbch/*.svh dv/model/*.svh rtl/pbch/*.sv rtl/pkg/*.sv rtl/mem/*.sv rtl/mem/sim/*.sv)

# Unique X values let +verilator+rand+reset+2 start every register at a
# random value, as in the other unit testbenches.
PBCH_FLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 \
	--top-module tb_pbch \
	--timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	+incdir+dv/model +incdir+dv/tb/pbch \
	-CFLAGS -O1 \
	--Mdir $(PBCH_BUILD)/obj \
	-o ../tb_pbch

.PHONY: build-pbch test-pbch

build-pbch: $(PBCH_BIN)

test-pbch: $(PBCH_BIN)
	@fail=0; for seed in $(PBCH_SEEDS); do \
	  $(PBCH_BIN) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 || fail=1; \
	done; exit $$fail

$(PBCH_BIN): $(PBCH_DEPS)
	@mkdir -p $(PBCH_BUILD)
	$(VERILATOR) $(PBCH_FLAGS) -f $(PBCH_RTL_F) -f $(PBCH_SIM_F) $(PBCH_TB)
