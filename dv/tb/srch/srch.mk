VERILATOR ?= verilator
BUILD ?= build

SRCH_BUILD := $(BUILD)/srch
SRCH_BIN := $(SRCH_BUILD)/tb_srch
SRCH_SEEDS ?= 1 2
SRCH_RTL_F := rtl/fth_srch.f
SRCH_TB := \
	dv/tb/srch/tb_srch_if.sv \
	dv/tb/srch/tb_srch_pkg.sv \
	dv/tb/srch/tb_srch.sv
SRCH_DEPS := $(SRCH_TB) $(SRCH_RTL_F) dv/tb/srch/srch.mk dv/tb/srch/waivers.vlt \
	$(wildcard dv/tb/srch/*.svh rtl/srch/*.sv rtl/pkg/*.sv rtl/llr/fth_llr_pkg.sv rtl/top/fth_dma_fifo.sv)

# Waivers are in dv/tb/srch/waivers.vlt, each with its reason. The RTL
# carries no timescale, so the testbench delays take theirs from
# --timescale, and unique X values let +verilator+rand+reset+2 randomize
# every register at start.
SRCH_FLAGS := --binary --timing --assert -O1 -j 2 --output-groups 0 \
	--top-module tb_srch \
	--timescale 1ns/1ps \
	--x-assign unique --x-initial unique \
	+incdir+dv/tb/srch \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	--Mdir $(SRCH_BUILD)/obj \
	-o ../tb_srch

.PHONY: build-srch test-srch

build-srch: $(SRCH_BIN)

test-srch: $(SRCH_BIN)
	@for seed in $(SRCH_SEEDS); do \
	  echo "tb_srch: seed $$seed"; \
	  $(SRCH_BIN) +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 || exit 1; \
	done

$(SRCH_BIN): $(SRCH_DEPS)
	@mkdir -p $(SRCH_BUILD)
	$(VERILATOR) $(SRCH_FLAGS) dv/tb/srch/waivers.vlt -f $(SRCH_RTL_F) $(SRCH_TB)
