# GATE-LEVEL TESTS (outside CI)
# Both run the one-engine fth_top netlist of make synth DESIGN=fth_top_e1 in
# Icarus Verilog with the ASAP7 cell models and the project's macro models.
# netlist-test replays the port trace of a tb_top run of the same RTL, which
# checks that run against the model, and compares the netlist's outputs.
IVERILOG ?= iverilog
VVP ?= vvp
NET_UNIT ?= fth_top_e1
NET_ENGINES ?= 1
NET_BUILD := $(BUILD)/netlist
NETLIST ?= $(BUILD)/synth/$(NET_UNIT)/results/asap7/$(NET_UNIT)/base/1_2_yosys.v
NET_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))
NET_MACROS = $(shell cat rtl/fth_mem_sim.f)
NET_SEED ?= 1
NET_TEST ?= net_smoke

.PHONY: netlist-reset netlist-test netlist-trace netlist-rtl

netlist-reset:
	@mkdir -p $(NET_BUILD)
	@test -f $(NETLIST) || { echo "netlist-reset: FAILED, no netlist $(NETLIST) (make synth DESIGN=$(NET_UNIT))"; exit 1; }
	@test -n "$(NET_CELLS)" || { echo "netlist-reset: FAILED, no ASAP7 cell models in $(FLOW_HOME)"; exit 1; }
	$(IVERILOG) -g2012 -o $(NET_BUILD)/reset.vvp -s tb_net_reset -I dv/tb/netlist rtl/pkg/fth_pkg.sv \
		dv/tb/netlist/tb_net_reset.sv $(NETLIST) $(NET_CELLS) $(NET_MACROS) \
		> $(NET_BUILD)/reset_build.log 2>&1 || { echo "netlist-reset: FAILED to build"; \
		grep -v "sorry: ifnone" $(NET_BUILD)/reset_build.log | tail -n 20; exit 1; }
	@start=$$(date +%s); \
	$(VVP) -n $(NET_BUILD)/reset.vvp +ENGINES=$(NET_ENGINES) > $(NET_BUILD)/reset.log 2>&1; \
	grep "^tb_net_reset" $(NET_BUILD)/reset.log | head -n 40; \
	echo "netlist-reset: run time $$(( $$(date +%s) - start )) s"; \
	grep -qx "tb_net_reset: PASS" $(NET_BUILD)/reset.log || { echo "netlist-reset: FAILED"; exit 1; }; \
	echo "netlist-reset: passed"

# Port trace of the RTL at NET_ENGINES engines, from a tb_top build that
# leaves out the test groups that reach into every engine
NET_TB_SOURCES := $(wildcard dv/tb/top/*.sv dv/tb/top/*.svh dv/tb/top/*.vlt dv/model/*.sv dv/model/*.svh) \
	dv/tb/netlist/tb_net_record.sv dv/tb/netlist/tb_net_ports.svh
NET_RTL_SOURCES := $(filter %.sv,$(shell cat rtl/fth_top.f rtl/fth_mem_sim.f 2>/dev/null))

$(NET_BUILD)/tb_top_trace: $(NET_TB_SOURCES) $(NET_RTL_SOURCES)
	@mkdir -p $(NET_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) -DTB_TOP_PORTS_ONLY -GENGINES=$(NET_ENGINES) +incdir+dv/tb/netlist \
		dv/tb/top/waivers.vlt -f $(TOP_RTL_F) -f $(TOP_SIM_F) $(TOP_MODEL) $(TOP_TB) \
		dv/tb/netlist/tb_net_record.sv --top-module tb_top --Mdir $(NET_BUILD)/trace_obj \
		-o ../tb_top_trace > $(NET_BUILD)/trace_build.log 2>&1 || { echo "netlist-trace: FAILED to build"; \
		tail -n 20 $(NET_BUILD)/trace_build.log; exit 1; }

netlist-trace: $(NET_BUILD)/tb_top_trace
	$(NET_BUILD)/tb_top_trace +verilator+seed+$(NET_SEED) +verilator+rand+reset+2 +SEED=$(NET_SEED) \
		+TEST=$(NET_TEST) +NET_TRACE=$(NET_BUILD)/trace.txt > $(NET_BUILD)/trace_run.log 2>&1 || \
		{ echo "netlist-trace: tb_top FAILED"; tail -n 20 $(NET_BUILD)/trace_run.log; exit 1; }
	@grep "^tb_top" $(NET_BUILD)/trace_run.log
	@echo "netlist-trace: $$(grep -c . $(NET_BUILD)/trace.txt) lines in $(NET_BUILD)/trace.txt"

netlist-test: netlist-trace
	@test -f $(NETLIST) || { echo "netlist-test: FAILED, no netlist $(NETLIST) (make synth DESIGN=$(NET_UNIT))"; exit 1; }
	@test -n "$(NET_CELLS)" || { echo "netlist-test: FAILED, no ASAP7 cell models in $(FLOW_HOME)"; exit 1; }
	$(IVERILOG) -g2012 -o $(NET_BUILD)/replay.vvp -s tb_net_replay -I dv/tb/netlist rtl/pkg/fth_pkg.sv \
		dv/tb/netlist/tb_net_replay.sv $(NETLIST) $(NET_CELLS) $(NET_MACROS) \
		> $(NET_BUILD)/replay_build.log 2>&1 || { echo "netlist-test: FAILED to build"; \
		grep -v "sorry: ifnone" $(NET_BUILD)/replay_build.log | tail -n 20; exit 1; }
	@start=$$(date +%s); \
	$(VVP) -n $(NET_BUILD)/replay.vvp +NET_TRACE=$(NET_BUILD)/trace.txt > $(NET_BUILD)/replay.log 2>&1; \
	grep "^tb_net_replay" $(NET_BUILD)/replay.log | head -n 40; \
	echo "netlist-test: run time $$(( $$(date +%s) - start )) s"; \
	grep -qx "tb_net_replay: PASS" $(NET_BUILD)/replay.log || { echo "netlist-test: FAILED"; exit 1; }; \
	echo "netlist-test: passed"

# The two benches on the RTL at NET_ENGINES engines in Verilator, which checks
# the benches and the trace themselves. Verilator has two states, so the
# reset bench cannot see an X here.
NET_RTL_FLAGS = --binary --timing -O1 -j 2 -Wno-fatal -Wno-TIMESCALEMOD -DNET_RTL=$(NET_ENGINES) \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" +incdir+dv/tb/netlist

$(NET_BUILD)/tb_net_%_rtl: dv/tb/netlist/tb_net_%.sv dv/tb/netlist/tb_net_ports.svh dv/tb/netlist/tb_net_dut.svh $(NET_RTL_SOURCES)
	@mkdir -p $(NET_BUILD)
	$(VERILATOR) $(NET_RTL_FLAGS) -f $(TOP_RTL_F) -f $(TOP_SIM_F) $< --top-module tb_net_$* \
		--Mdir $(NET_BUILD)/rtl_$*_obj -o ../tb_net_$*_rtl > $(NET_BUILD)/rtl_$*_build.log 2>&1 || \
		{ echo "netlist-rtl: $* bench FAILED to build"; tail -n 20 $(NET_BUILD)/rtl_$*_build.log; exit 1; }

netlist-rtl: netlist-trace $(NET_BUILD)/tb_net_reset_rtl $(NET_BUILD)/tb_net_replay_rtl
	@$(NET_BUILD)/tb_net_reset_rtl +ENGINES=$(NET_ENGINES) > $(NET_BUILD)/rtl_reset.log 2>&1; \
	$(NET_BUILD)/tb_net_replay_rtl +NET_TRACE=$(NET_BUILD)/trace.txt > $(NET_BUILD)/rtl_replay.log 2>&1; \
	grep -h "^tb_net" $(NET_BUILD)/rtl_reset.log $(NET_BUILD)/rtl_replay.log | head -n 40; \
	grep -qx "tb_net_reset: PASS" $(NET_BUILD)/rtl_reset.log && grep -qx "tb_net_replay: PASS" $(NET_BUILD)/rtl_replay.log \
		|| { echo "netlist-rtl: FAILED"; exit 1; }; \
	echo "netlist-rtl: passed"

# TWO-STATE REPLAY (outside CI)
# netlist-random replays the same trace on the netlist in Verilator, with
# every flop and macro word drawn at random, once per seed. Yosys turns the
# functions of the ASAP7 Liberty cells into Verilog models of two states.
# The ICG cells have no function there and are left out, so a netlist that
# uses one fails to build. netlist-cells checks those models against the
# PDK's on the fth_crc_buf netlist (make synth DESIGN=fth_crc_buf), bit by
# bit wherever the Icarus run of the PDK models is known.
NET_SEEDS ?= 4
NET_RANDOM_LIMIT ?= 60m
NET_LIBERTY = $(foreach group,AO INVBUF OA SIMPLE,$(firstword $(wildcard \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)_RVT_SS_nldm_2*.lib.gz))) \
	$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_2*.lib)
NET_CELL_MODELS := $(NET_BUILD)/asap7_cells.v
NET_CELLS_NETLIST ?= $(BUILD)/synth/fth_crc_buf/results/asap7/fth_crc_buf/base/1_2_yosys.v
# NET_HIER_BLOCKS names RTL modules that are built apart, each netlist module
# made from one as a library of its own (--lib-create), inner blocks first.
# The bench is then built from the rest of the netlist and the libraries.
NET_HIER_BLOCKS ?= fth_pe fth_pe_core fth_pe_psum fth_pe_llr_mem fth_crc fth_pe_ptr fth_path fth_pe_decide
NET_SPLIT := $(NET_BUILD)/split
NET_BLOCK_OBJ := $(NET_BUILD)/blocks_obj
NET_COMMON_FLAGS = -O1 -j 2 -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --output-split 20000 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
NET_RANDOM_FLAGS = --cc --exe --main --build --timing $(NET_COMMON_FLAGS) +incdir+dv/tb/netlist
NET_BLOCK_FLAGS = --cc --build $(NET_COMMON_FLAGS)

.PHONY: netlist-random netlist-cells FORCE

$(NET_CELL_MODELS):
	@mkdir -p $(NET_BUILD)/liberty
	@test $(words $(NET_LIBERTY)) -eq 5 || { echo "netlist-random: FAILED, ASAP7 Liberty files missing in $(FLOW_HOME)"; exit 1; }
	for lib in $(NET_LIBERTY); do gunzip -cf $$lib > $(NET_BUILD)/liberty/$$(basename $$lib .gz); done
	$(YOSYS) -q -l $(NET_BUILD)/asap7_cells.log -p "read_liberty -ignore_miss_func \
		$(addprefix $(NET_BUILD)/liberty/,$(notdir $(NET_LIBERTY:.gz=))); opt_clean -purge; \
		write_verilog -noattr $@.tmp" > /dev/null || { echo "netlist-random: FAILED to convert the Liberty cells"; exit 1; }
	@mv $@.tmp $@

# The netlist path and the block list are kept in files, so that a change of
# either rebuilds the bench even when the other netlist is older.
$(NET_BUILD)/random_netlist.txt: FORCE
	@mkdir -p $(NET_BUILD)
	@echo "$(abspath $(NETLIST)) $(NET_HIER_BLOCKS)" > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# Verilator's own --hierarchical is not used, because each of its passes
# parses the whole netlist, and its first pass on fth_top_e1 was ended by the
# kernel at 11.5 GB. Each block here reads only its own modules, so the peak
# is that of the flat fth_top shell, built last with the bench.
$(NET_BUILD)/tb_net_replay_random: dv/tb/netlist/tb_net_replay.sv dv/tb/netlist/tb_net_ports.svh \
		dv/tb/netlist/tb_net_dut.svh dv/tb/netlist/net_blocks.py $(NET_CELL_MODELS) \
		$(NET_BUILD)/random_netlist.txt $(wildcard $(NETLIST))
	@test -f $(NETLIST) || { echo "netlist-random: FAILED, no netlist $(NETLIST) (make synth DESIGN=$(NET_UNIT))"; exit 1; }
	@rm -rf $(NET_SPLIT) $(NET_BLOCK_OBJ) $(NET_BUILD)/random_build.time
	$(PYTHON) dv/tb/netlist/net_blocks.py --top fth_top $(NETLIST) $(NET_SPLIT) $(NET_HIER_BLOCKS) \
		|| { echo "netlist-random: FAILED to split the netlist"; exit 1; }
	@start=$$(date +%s); libs=; \
	while IFS='|' read -r block files inner; do \
	  wrappers=; \
	  for name in $$inner; do wrappers="$$wrappers $(NET_BLOCK_OBJ)/$$name/$$name.sv"; done; \
	  if [ "$$block" = fth_top ]; then top="$$files$$wrappers"; continue; fi; \
	  echo "netlist-random: building block $$block"; \
	  /usr/bin/time -f "$$block %e s %M kB" -a -o $(NET_BUILD)/random_build.time \
	    $(VERILATOR) $(NET_BLOCK_FLAGS) --lib-create $$block --top-module $$block --Mdir $(NET_BLOCK_OBJ)/$$block \
	    $(NET_CELL_MODELS) $(NET_MACROS) $$files $$wrappers > $(NET_BUILD)/random_$$block.log 2>&1 || \
	    { echo "netlist-random: block $$block FAILED to build"; grep "%Error" $(NET_BUILD)/random_$$block.log | head -n 20; exit 1; }; \
	  libs="$(abspath $(NET_BLOCK_OBJ))/$$block/lib$$block.a $$libs"; \
	done < $(NET_SPLIT)/blocks.txt; \
	echo "netlist-random: building the bench"; \
	/usr/bin/time -f "bench %e s %M kB" -a -o $(NET_BUILD)/random_build.time \
	  $(VERILATOR) $(NET_RANDOM_FLAGS) rtl/pkg/fth_pkg.sv dv/tb/netlist/tb_net_replay.sv $(NET_CELL_MODELS) \
	  $$top $(NET_MACROS) $$libs --top-module tb_net_replay --Mdir $(NET_BUILD)/random_obj \
	  -o ../tb_net_replay_random > $(NET_BUILD)/random_build.log 2>&1 || { echo "netlist-random: FAILED to build"; \
	  grep "%Error" $(NET_BUILD)/random_build.log | head -n 20; tail -n 5 $(NET_BUILD)/random_build.log; exit 1; }; \
	echo "netlist-random: bench built in $$(( $$(date +%s) - start )) s, $$(sort -k4 -n $(NET_BUILD)/random_build.time \
	  | tail -n 1 | cut -d ' ' -f 4) kB peak in one step"

# Cell types that netlist-cells has not compared, listed for the log
NET_CELL_TYPES = grep -ho "^ *[A-Za-z0-9_]*_ASAP7_75t_[RLS]L* " $(1) | sort -u

netlist-random: netlist-trace $(NET_BUILD)/tb_net_replay_random
	@if [ -f $(NET_CELLS_NETLIST) ]; then \
	  unchecked=$$(comm -23 <($(call NET_CELL_TYPES,$(NETLIST))) <($(call NET_CELL_TYPES,$(NET_CELLS_NETLIST))) | tr -s ' \n' ' '); \
	  echo "netlist-random: cell types not compared by netlist-cells:$${unchecked:- none}"; \
	else \
	  echo "netlist-random: no netlist $(NET_CELLS_NETLIST), so no cell type is compared by netlist-cells"; \
	fi
	@failed=0; \
	for seed in $$(seq 1 $(NET_SEEDS)); do \
	  log=$(NET_BUILD)/random_$$seed.log; \
	  start=$$(date +%s); \
	  timeout $(NET_RANDOM_LIMIT) $(NET_BUILD)/tb_net_replay_random +NET_TRACE=$(NET_BUILD)/trace.txt \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	  status=$$?; \
	  grep "^tb_net_replay" $$log | head -n 20; \
	  if [ $$status -eq 124 ]; then \
	    echo "netlist-random: seed $$seed FAILED, stopped after $(NET_RANDOM_LIMIT) (log $$log)"; failed=1; \
	  elif grep -qx "tb_net_replay: PASS" $$log; then \
	    echo "netlist-random: seed $$seed passed in $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "netlist-random: seed $$seed FAILED (log $$log)"; failed=1; \
	  fi; \
	done; \
	test $$failed -eq 0 || { echo "netlist-random: FAILED"; exit 1; }; \
	echo "netlist-random: passed, $(NET_SEEDS) seeds"

netlist-cells: $(NET_CELL_MODELS)
	@test -f $(NET_CELLS_NETLIST) || { echo "netlist-cells: FAILED, no netlist $(NET_CELLS_NETLIST) (make synth DESIGN=fth_crc_buf)"; exit 1; }
	@test -n "$(NET_CELLS)" || { echo "netlist-cells: FAILED, no ASAP7 cell models in $(FLOW_HOME)"; exit 1; }
	$(IVERILOG) -g2012 -o $(NET_BUILD)/cells.vvp -s tb_net_cells dv/tb/netlist/tb_net_cells.sv \
		$(NET_CELLS_NETLIST) $(NET_CELLS) > $(NET_BUILD)/cells_icarus_build.log 2>&1 || \
		{ echo "netlist-cells: FAILED to build in Icarus"; tail -n 20 $(NET_BUILD)/cells_icarus_build.log; exit 1; }
	$(VVP) -n $(NET_BUILD)/cells.vvp +NET_RECORD +NET_CELLS_FILE=$(NET_BUILD)/cells.txt > $(NET_BUILD)/cells_icarus.log 2>&1
	@grep -q "^tb_net_cells: .* recorded" $(NET_BUILD)/cells_icarus.log || { echo "netlist-cells: FAILED in Icarus"; \
		tail -n 20 $(NET_BUILD)/cells_icarus.log; exit 1; }
	$(VERILATOR) $(NET_RANDOM_FLAGS) dv/tb/netlist/tb_net_cells.sv $(NET_CELL_MODELS) $(NET_CELLS_NETLIST) \
		--top-module tb_net_cells --Mdir $(NET_BUILD)/cells_obj -o ../tb_net_cells \
		> $(NET_BUILD)/cells_build.log 2>&1 || { echo "netlist-cells: FAILED to build in Verilator"; \
		grep "%Error" $(NET_BUILD)/cells_build.log | head -n 20; exit 1; }
	@failed=0; \
	for seed in $$(seq 1 $(NET_SEEDS)); do \
	  log=$(NET_BUILD)/cells_$$seed.log; \
	  $(NET_BUILD)/tb_net_cells +NET_CELLS_FILE=$(NET_BUILD)/cells.txt +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1; \
	  grep "^tb_net_cells" $$log | head -n 20; \
	  grep -qx "tb_net_cells: PASS" $$log || failed=1; \
	done; \
	test $$failed -eq 0 || { echo "netlist-cells: FAILED"; exit 1; }; \
	echo "netlist-cells: passed, $(NET_SEEDS) seeds"
