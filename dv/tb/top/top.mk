VERILATOR ?= verilator
BUILD ?= build

TOP_BUILD := $(BUILD)/top
TOP_SEED ?= 1
TOP_TEST ?= all
TOP_RTL_F ?= rtl/fth_top.f
TOP_SIM_F ?= rtl/fth_mem_sim.f

TOP_MODEL := dv/model/fth_model_pkg.sv dv/model/fth_model_dec_pkg.sv dv/model/fth_model_srch_pkg.sv
TOP_TB := dv/tb/top/tb_top_if.sv dv/tb/top/tb_top_pkg.sv dv/tb/top/tb_top.sv
TOP_HEADERS := $(wildcard dv/model/*.svh dv/tb/top/*.svh)
TOP_PKGS := rtl/pkg/fth_pkg.sv rtl/pkg/fth_tables_pkg.sv

# Waivers are in dv/tb/top/waivers.vlt. The RTL carries no timescale, so the
# testbench clock takes its unit from --timescale.
TOP_BUILD_JOBS ?= 2
TOP_VFLAGS := --binary --timing --assert -O1 -j $(TOP_BUILD_JOBS) --output-groups 0 --timescale 1ps/1ps \
	--x-assign unique --x-initial unique \
	+incdir+dv/model +incdir+dv/tb/top \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
TOP_RUN_FLAGS := +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 +SEED=$(TOP_SEED)

.PHONY: test-top test-srch_model top-build

# TOP-LEVEL TESTBENCH
test-top: $(TOP_BUILD)/tb_top
	$(TOP_BUILD)/tb_top $(TOP_RUN_FLAGS) +TEST=$(TOP_TEST)

top-build: $(TOP_BUILD)/tb_top

$(TOP_BUILD)/tb_top: $(TOP_TB) $(TOP_MODEL) $(TOP_HEADERS) dv/tb/top/waivers.vlt dv/tb/top/top.mk \
		$(TOP_RTL_F) $(TOP_SIM_F) $(filter %.sv %.svh %.v,$(shell cat $(TOP_RTL_F) $(TOP_SIM_F) 2>/dev/null))
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) dv/tb/top/waivers.vlt -f $(TOP_RTL_F) -f $(TOP_SIM_F) \
		$(TOP_MODEL) $(TOP_TB) --top-module tb_top --Mdir $(TOP_BUILD)/obj -o ../tb_top

# SEARCH MODEL SELF-TEST
test-srch_model: $(TOP_BUILD)/tb_srch_model
	$(TOP_BUILD)/tb_srch_model

$(TOP_BUILD)/tb_srch_model: $(TOP_PKGS) $(TOP_MODEL) $(TOP_HEADERS) dv/tb/top/tb_srch_model.sv \
		dv/tb/top/waivers.vlt dv/tb/top/top.mk
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) dv/tb/top/waivers.vlt $(TOP_PKGS) $(TOP_MODEL) \
		dv/tb/top/tb_srch_model.sv --top-module tb_srch_model --Mdir $(TOP_BUILD)/srch_obj \
		-o ../tb_srch_model
