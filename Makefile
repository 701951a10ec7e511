# Fathom-SCL build, lint, test and analysis targets.
SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build
FLOW_HOME ?= /opt/orfs/flow
JOBS ?= 4
export TMPDIR ?= /tmp

# C++ OF THE VERILATOR BUILDS
# Object files go through ccache when it is installed. The cache is kept in
# the build folder, so an empty HOME works, and the mutant copies, which
# inherit CCACHE_DIR, share it. Verilator's precompiled headers need the
# sloppiness below, or ccache refuses every file.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# UNIT TESTBENCHES
# Each dv/tb/<name>/<name>.mk provides the target test-<name>.
TESTS := mem vectors model model_proof frz llr pbch csr dma srch_model path path_proof crc crc_proof engine engine_proof srch enc rm ras top_main top_reset
# Tests that fail today. They run after the others and report, and the
# release notes list them.
KNOWN_FAIL :=

-include $(wildcard dv/tb/*/*.mk)
-include dv/coverage/coverage.mk

# Testbench fragments with their own target names
build-model: model-build
test-model: model

# Top-level test groups; the others are in dv/tb/top/*.mk
TOP_MAIN_TESTS := selfcheck,al_levels,dci_sizes,random,overlap,illegal,decerr,late_llrs,llr_errors,abort,abort_deadline,ingest_rate,ingest_levels,throughput,llr_first_beat
TOP_RESET_TESTS := reset,reset_one_edge
build-top: top-build
test-top_main: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_MAIN_TESTS)
test-top_reset: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_RESET_TESTS)

# SHIPPED BUILDS: top:file list
BUILDS := fth_ram_sp:rtl/fth_mem.f \
          fth_ram_1r1w:rtl/fth_mem.f \
          fth_flop_par:rtl/fth_mem.f \
          fth_path:rtl/fth_path_crc.f \
          fth_crc:rtl/fth_path_crc.f \
          fth_pe:rtl/fth_engine.f \
          fth_frz:rtl/fth_frz.f \
          fth_llr:rtl/fth_llr.f \
          fth_csr:rtl/fth_top_units.f \
          fth_dma:rtl/fth_top_units.f \
          fth_srch:rtl/fth_srch.f \
          fth_enc:rtl/fth_enc.f \
          fth_rm:rtl/fth_rm.f \
          fth_ras:rtl/fth_ras.f \
          fth_pbch:rtl/fth_pbch.f \
          fth_top:rtl/fth_top.f
# Builds at the proof size of fth_pkg (list size 4, N = 16), top:file list:proof
PROOF_BUILDS := fth_path:rtl/fth_path_crc.f:proof \
                fth_crc:rtl/fth_path_crc.f:proof \
                fth_pe:rtl/fth_engine.f:proof
# Builds with parameter overrides, top:file list::name=value[,name=value]
PARAM_BUILDS := fth_top:rtl/fth_top.f::NUM_ENGINES=1

.PHONY: all lint test elab vectors cycles mutants formal test-coverage clean

all: lint test elab

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	@fail=0; for b in $(BUILDS) $(PROOF_BUILDS) $(PARAM_BUILDS); do IFS=: read -r top list size params <<< "$$b"; \
	  name=$$top$${size:+_$$size}$${params:+_$${params//,/_}}; defines=$${size:+-DFTH_PROOF_SIZE}; \
	  vparams=; sparams=; for p in $${params//,/ }; do vparams+=" -G$$p"; sparams+=" -G $$p"; done; \
	  if [ ! -f $$list ]; then echo "lint: $$name: missing $$list"; fail=1; continue; fi; \
	  if $(VERILATOR) --lint-only -Wall -Wno-MULTITOP $$defines $$vparams --top-module $$top -f dv/lint/verilator.vlt.f \
	       -f $$list -f rtl/fth_mem_sim.f > $(BUILD)/lint/$$name.verilator.log 2>&1; \
	  then echo "lint: $$name: verilator clean"; \
	  else echo "lint: $$name: verilator FAILED"; cat $(BUILD)/lint/$$name.verilator.log; fail=1; fi; \
	  if $(SLANG) --quiet -Werror $$defines $$sparams --top $$top -f $$list -f rtl/fth_mem_sim.f > $(BUILD)/lint/$$name.slang.log 2>&1; \
	  then echo "lint: $$name: slang clean"; \
	  else echo "lint: $$name: slang FAILED"; cat $(BUILD)/lint/$$name.slang.log; fail=1; fi; \
	done; exit $$fail

# TESTS
# The top-level groups share one tb_top build, made once ahead of them.
TOP_GROUPS = $(filter top_%,$(TESTS) $(KNOWN_FAIL))

test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/*.ok
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(TESTS)); \
	$(if $(KNOWN_FAIL),$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(KNOWN_FAIL));) \
	pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  if [ -f $(BUILD)/logs/$$t.ok ]; then pass=$$((pass+1)); echo "test $$t: passed"; \
	  else fail=$$((fail+1)); echo "test $$t: FAILED, log $(BUILD)/logs/$$t.log"; tail -n 30 $(BUILD)/logs/$$t.log; fi; \
	done; \
	for t in $(KNOWN_FAIL); do \
	  if [ -f $(BUILD)/logs/$$t.ok ]; then echo "test $$t: known issue, passed this time"; \
	  else known=$$((known+1)); echo "test $$t: failed (known issue)"; grep -E "FAIL|fail" $(BUILD)/logs/$$t.log | tail -n 5; fi; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

$(addprefix run-,$(TOP_GROUPS)): top-prebuild

.PHONY: top-prebuild
top-prebuild:
	@mkdir -p $(BUILD)/logs
	@$(MAKE) --no-print-directory top-build > $(BUILD)/logs/top-build.log 2>&1 || \
	  { echo "tb_top build failed, log $(BUILD)/logs/top-build.log"; tail -n 30 $(BUILD)/logs/top-build.log; exit 1; }

# UNIT_NICE lowers the priority of every test but the top-level groups, which
# make ci sets to keep the tb_top build and runs ahead.
UNIT_NICE ?= 0
run-%:
	@rm -f $(BUILD)/logs/$*.ok
	@if $(if $(filter top_%,$*),,nice -n $(UNIT_NICE)) $(MAKE) --no-print-directory test-$* > $(BUILD)/logs/$*.log 2>&1; \
	then touch $(BUILD)/logs/$*.ok; fi; true

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	@test -d $(FLOW_HOME)/platforms/asap7/lib/NLDM || { echo "elab: ASAP7 platform not found at $(FLOW_HOME)"; exit 1; }
	@fail=0; for b in $(BUILDS) $(PROOF_BUILDS) $(PARAM_BUILDS); do IFS=: read -r top list size params <<< "$$b"; \
	  name=$$top$${size:+_$$size}$${params:+_$${params//,/_}}; \
	  sparams=; for p in $${params//,/ }; do sparams+=" -G $$p"; done; \
	  if TOP=$$top LIST=$$list DEFINES="$${size:+-D FTH_PROOF_SIZE}$$sparams" LIBDIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM \
	       $(YOSYS) -q -c syn/elab.tcl > $(BUILD)/elab/$$name.log 2>&1; \
	  then echo "elab: $$name: clean"; \
	  else echo "elab: $$name: FAILED"; tail -n 40 $(BUILD)/elab/$$name.log; fail=1; fi; \
	done; exit $$fail

# OUTSIDE CI
vectors:
	$(PYTHON) -m venv $(BUILD)/venv
	$(BUILD)/venv/bin/pip install -q -r dv/scripts/requirements.txt
	$(BUILD)/venv/bin/python dv/scripts/gen_tables.py
	$(BUILD)/venv/bin/python dv/scripts/gen_vectors.py
	$(BUILD)/venv/bin/python dv/scripts/gen_pbch.py --check
	$(BUILD)/venv/bin/python dv/scripts/gen_pbch.py --vectors dv/tests/cases

cycles:
	$(PYTHON) dv/scripts/cycle_model.py

mutants:
	bash dv/mutants/run.sh $(BUILD)/mutants

# FORMAL
# Pointer safety at the proof size and job accounting of the status path.
# Each sby project has one task per property group and a cover task, and the
# same properties then run as SVA in a random Verilator testbench. Tasks run
# one at a time, because sby -j stalls the remaining tasks once one of them
# fails.
FORMAL_PROJECTS := ptr frame job
FORMAL_TASKS_ptr := owner free read count cover
FORMAL_TASKS_frame := owner free read count cover
FORMAL_TASKS_job := once slot log progress cover
FORMAL_SVA_TBS := tb_pe_ptr tb_job_stat
FORMAL_SVA_tb_pe_ptr := rtl/pkg/fth_pkg.sv rtl/engine/fth_pe_pkg.sv rtl/engine/fth_pe_ptr.sv \
	dv/formal/fth_pe_ptr_check.sv dv/formal/fth_pe_ptr_bind.sv dv/formal/fth_pe_ptr_env.sv \
	dv/formal/tb_pe_ptr.sv
FORMAL_SVA_tb_job_stat := rtl/pkg/fth_pkg.sv rtl/pkg/fth_if_pkg.sv rtl/mem/fth_mem_pkg.sv \
	rtl/mem/fth_secded_enc.sv rtl/mem/fth_secded_dec.sv rtl/mem/fth_ram_1r1w_cell.sv \
	rtl/mem/fth_ram_secded.sv rtl/mem/fth_ram_grid.sv \
	rtl/mem/fth_ram_1r1w.sv rtl/top/fth_csr_log.sv rtl/top/fth_csr.sv rtl/top/fth_dma_stat.sv \
	dv/formal/fth_job_stat_check.sv dv/formal/fth_job_log_check.sv dv/formal/fth_job_bind.sv \
	dv/formal/fth_job_stat_env.sv dv/formal/tb_job_stat.sv
FORMAL_DEFINES_tb_pe_ptr := +define+FTH_PROOF_SIZE
FORMAL_DEFINES_tb_job_stat := +define+FTH_JOB_PROGRESS

# A task that has not ended after FORMAL_LIMIT seconds fails.
FORMAL_LIMIT ?= 300

formal:
	@mkdir -p $(BUILD)/formal
	@fail=0; for p in $(FORMAL_PROJECTS); do \
	  case $$p in ptr) tasks="$(FORMAL_TASKS_ptr)";; frame) tasks="$(FORMAL_TASKS_frame)";; \
	    job) tasks="$(FORMAL_TASKS_job)";; *) echo "formal: $$p: no task list"; fail=1; continue;; esac; \
	  for t in $$tasks; do \
	    dir=$(BUILD)/formal/$${p}_$$t; rm -rf $$dir; \
	    timeout $(FORMAL_LIMIT) sby -f -d $$dir dv/formal/$$p.sby $$t > $$dir.log 2>&1; \
	    status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	    if [ "$$status" = PASS ]; then \
	      if [ $$t = cover ]; then echo "formal: $${p}_$$t: PASS, every cover reached"; \
	      else echo "formal: $${p}_$$t: PASS, proved by k-induction"; fi; \
	    else echo "formal: $${p}_$$t: FAILED ($${status:-no status})"; \
	      grep -E "summary|ERROR" $$dir/logfile.txt 2>/dev/null | tail -n 20; fail=1; fi; \
	  done; \
	done; [ $$fail -eq 0 ]
	@fail=0; for tb in $(FORMAL_SVA_TBS); do \
	  case $$tb in tb_pe_ptr) src="$(FORMAL_SVA_tb_pe_ptr)"; def="$(FORMAL_DEFINES_tb_pe_ptr)";; \
	    tb_job_stat) src="$(FORMAL_SVA_tb_job_stat)"; def="$(FORMAL_DEFINES_tb_job_stat)";; \
	    *) echo "formal: $$tb: no source list"; fail=1; continue;; esac; \
	  if ! $(VERILATOR) --binary --timing --assert -O1 -j $(JOBS) --top-module $$tb --timescale 1ns/1ps \
	    $$def -CFLAGS -O1 --Mdir $(BUILD)/formal/sva_$$tb -o $$tb $$src \
	    > $(BUILD)/formal/$${tb}_build.log 2>&1; then \
	    echo "formal: $$tb: SVA build FAILED"; tail -n 30 $(BUILD)/formal/$${tb}_build.log; fail=1; continue; fi; \
	  $(BUILD)/formal/sva_$$tb/$$tb +seed=1 > $(BUILD)/formal/$$tb.log 2>&1; rc=$$?; \
	  grep "^$$tb:" $(BUILD)/formal/$$tb.log; \
	  if [ $$rc -eq 0 ] && grep -qx PASS $(BUILD)/formal/$$tb.log && ! grep -q "%Error" $(BUILD)/formal/$$tb.log; \
	  then echo "formal: $$tb: SVA run passed"; \
	  else echo "formal: $$tb: SVA run FAILED"; grep -m 10 "%Error" $(BUILD)/formal/$$tb.log; \
	    tail -n 5 $(BUILD)/formal/$$tb.log; fail=1; fi; \
	done; [ $$fail -eq 0 ]

# FORMAL, ENCODE JOB ACCOUNTING
# Jobs taken by fth_enc to the headers it sends, and headers taken by fth_rm
# to the statuses it offers, each closed by induction with the datapaths cut.
# The SVA testbench runs both checkers on the whole encode path.
FORMAL_ENC_TASKS := header offer cover
FORMAL_ENC_SVA := rtl/pkg/fth_pkg.sv rtl/pkg/fth_if_pkg.sv rtl/pkg/fth_tables_pkg.sv \
	rtl/mem/fth_mem_pkg.sv rtl/mem/fth_secded_enc.sv rtl/mem/fth_secded_dec.sv \
	rtl/mem/sim/fth_sim_sram.sv rtl/mem/sim/fakeram7_64x256.sv rtl/mem/fth_ram_sp_cell.sv \
	rtl/mem/fth_ram_1r1w_cell.sv rtl/mem/fth_ram_secded.sv rtl/mem/fth_ram_grid.sv \
	rtl/mem/fth_ram_sp.sv rtl/mem/fth_ram_1r1w.sv rtl/mem/fth_flop_par.sv \
	rtl/enc/fth_enc_pkg.sv rtl/enc/fth_enc_crc.sv rtl/enc/fth_enc_ins.sv rtl/enc/fth_enc_xform.sv \
	rtl/enc/fth_enc.sv rtl/enc/fth_rm_pkg.sv rtl/enc/fth_rm_fifo.sv rtl/enc/fth_rm_prep.sv \
	rtl/enc/fth_rm_cw_store.sv rtl/enc/fth_rm_walk.sv rtl/enc/fth_rm_select.sv \
	rtl/enc/fth_rm_pack.sv rtl/enc/fth_rm_fbuf.sv rtl/enc/fth_rm_drain.sv rtl/enc/fth_rm.sv \
	dv/formal/fth_enc_job_check.sv dv/formal/fth_enc_rm_check.sv dv/formal/fth_enc_job_env.sv \
	dv/formal/tb_enc_job.sv

.PHONY: formal-enc
formal: formal-enc

formal-enc:
	@mkdir -p $(BUILD)/formal
	@fail=0; for t in $(FORMAL_ENC_TASKS); do \
	  dir=$(BUILD)/formal/enc_$$t; rm -rf $$dir; \
	  timeout $(FORMAL_LIMIT) sby -f -d $$dir dv/formal/enc.sby $$t > $$dir.log 2>&1; \
	  status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	  if [ "$$status" = PASS ]; then \
	    if [ $$t = cover ]; then echo "formal: enc_$$t: PASS, every cover reached"; \
	    else echo "formal: enc_$$t: PASS, proved by k-induction"; fi; \
	  else echo "formal: enc_$$t: FAILED ($${status:-no status})"; \
	    grep -E "summary|ERROR" $$dir/logfile.txt 2>/dev/null | tail -n 20; fail=1; fi; \
	done; [ $$fail -eq 0 ]
	@if ! $(VERILATOR) --binary --timing --assert -O1 -j $(JOBS) --top-module tb_enc_job \
	  --timescale 1ns/1ps -CFLAGS -O1 --Mdir $(BUILD)/formal/sva_tb_enc_job -o tb_enc_job \
	  $(FORMAL_ENC_SVA) > $(BUILD)/formal/tb_enc_job_build.log 2>&1; then \
	  echo "formal: tb_enc_job: SVA build FAILED"; tail -n 30 $(BUILD)/formal/tb_enc_job_build.log; \
	  exit 1; fi
	@$(BUILD)/formal/sva_tb_enc_job/tb_enc_job +seed=1 > $(BUILD)/formal/tb_enc_job.log 2>&1; rc=$$?; \
	grep "^tb_enc_job:" $(BUILD)/formal/tb_enc_job.log; \
	if [ $$rc -eq 0 ] && grep -qx PASS $(BUILD)/formal/tb_enc_job.log && \
	  ! grep -q "%Error" $(BUILD)/formal/tb_enc_job.log; then echo "formal: tb_enc_job: SVA run passed"; \
	else echo "formal: tb_enc_job: SVA run FAILED"; grep -m 10 "%Error" $(BUILD)/formal/tb_enc_job.log; \
	  tail -n 5 $(BUILD)/formal/tb_enc_job.log; exit 1; fi

clean:
	rm -rf $(BUILD)

# CI: the README's test command
# The parts run side by side, each into its own log, which is printed when
# the part ends. The tb_top build and the top-level runs are the longest
# chain, so lint, elab, the unit tests and the mutants run at a lower
# priority and take the cores that this chain leaves idle. The proofs keep
# the normal priority and run one task at a time, as in make formal. A
# proof task shares its core with the builds here, so it may take 900
# seconds instead of 300, as a mutant may take an hour. The wall time of
# every part follows, and the test count stays the last line.
CI_PARTS := lint elab test-coverage mutants-ci formal
CI_NICE := 10
CI_NICE_PARTS := lint elab mutants-ci
CI_ARGS_formal := -j1 FORMAL_LIMIT=900

ci:
	@mkdir -p $(BUILD)/ci
	@rm -f $(BUILD)/ci/*.time
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -O -j$(words $(CI_PARTS)) $(addprefix ci-,$(CI_PARTS)); \
	status=0; for part in $(CI_PARTS); do \
	  if [ -f $(BUILD)/ci/$$part.time ]; then read -r rc from to < $(BUILD)/ci/$$part.time; \
	  else echo "ci: $$part did not finish"; status=1; continue; fi; \
	  if [ $$rc -eq 0 ]; then echo "ci: $$part passed, $$((to - from)) s from $$((from - start)) s to $$((to - start)) s"; \
	  else echo "ci: $$part FAILED, $$((to - from)) s from $$((from - start)) s to $$((to - start)) s"; status=1; fi; \
	done; \
	echo "ci: took $$(( $$(date +%s) - start )) s"; \
	count=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci/test-coverage.log 2>/dev/null | tail -n 1); \
	if [ -n "$$count" ]; then echo "$$count"; else echo "ci: the tests gave no count"; status=1; fi; \
	exit $$status

ci-%:
	@from=$$(date +%s); \
	$(if $(filter $(CI_NICE_PARTS),$*),nice -n $(CI_NICE)) $(MAKE) --no-print-directory $* $(CI_ARGS_$*) UNIT_NICE=$(CI_NICE) \
	  > $(BUILD)/ci/$*.log 2>&1; \
	echo "$$? $$from $$(date +%s)" > $(BUILD)/ci/$*.time; \
	cat $(BUILD)/ci/$*.log

# Every test runs once, in the coverage build, and the test count is repeated
# after the coverage verdict.
test-coverage:
	@$(MAKE) --no-print-directory coverage; status=$$?; \
	count=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COV_REPORT)/tests.txt 2>/dev/null | tail -n 1); \
	echo "coverage report: $(COV_REPORT), test logs: $(COV_BUILD)/logs"; \
	if [ -n "$$count" ]; then echo "$$count"; else echo "test-coverage: the tests gave no count"; status=1; fi; \
	exit $$status

# A mutant builds on two cores, and one mutant for every four cores runs
# beside the rest of make ci. Their time-out is longer than that of make
# mutants, because they share the cores with the other parts.
mutants-ci:
	MUTANT_JOBS=$${MUTANT_JOBS:-$$(( $(JOBS) > 7 ? $(JOBS) / 4 : 1 ))} MUTANT_TIMEOUT=$${MUTANT_TIMEOUT:-3600} \
	  bash dv/mutants/run.sh $(BUILD)/mutants ci

# SYNTHESIS
# DESIGN names units of syn/config.mk to run in turn, otherwise every unit runs.
# SYNTH_TIMING=0 skips the timing step and SYNTH_PART_WAIT=<minutes> lets a
# top level wait for the run of its part beside it (syn/synth.sh).
.PHONY: synth
synth:
	bash syn/synth.sh $(BUILD)/synth $(DESIGN)

# FORMAL: SEARCH SIDE
# Job accounting of fth_srch. The sby tasks run first, then the same checker
# runs as SVA in tb_srch_job. intake, groups and cover take the search proof
# size of fth_pkg (FTH_SRCH_PROOF_SIZE) with every neighbour free. batch takes
# one table beat (FTH_SRCH_PROOF_BEAT), one engine and one batch at a time, so
# that its depth holds a whole batch. take and take_cover run at the shipped
# size with the record unit's outputs cut, and take proves a_take_kept by
# k-induction. The index selects in fth_srch are wider than the reduced
# hypothesis and candidate arrays, so WIDTHTRUNC is waived for this build
# alone.
FORMAL_SRCH_TASKS := intake groups batch cover take take_cover
FORMAL_SRCH_SVA := rtl/pkg/fth_pkg.sv rtl/pkg/fth_tables_pkg.sv rtl/pkg/fth_if_pkg.sv \
	rtl/llr/fth_llr_pkg.sv rtl/srch/fth_srch_pkg.sv rtl/top/fth_dma_fifo.sv \
	rtl/srch/fth_srch_accept.sv rtl/srch/fth_srch_prog.sv rtl/srch/fth_srch_slot.sv \
	rtl/srch/fth_srch_disp.sv rtl/srch/fth_srch_dil.sv rtl/srch/fth_srch_rank.sv \
	rtl/srch/fth_srch_rec.sv rtl/srch/fth_srch_sum.sv rtl/srch/fth_srch.sv \
	dv/formal/fth_srch_job_check.sv dv/formal/fth_srch_take_check.sv dv/formal/fth_srch_job_env.sv \
	dv/formal/tb_srch_job.sv

# One sby task t, stopped after limit seconds
define formal_srch_task
	dir=$(BUILD)/formal/srch_$$t; rm -rf $$dir; start=$$(date +%s); \
	timeout $$limit sby -f -d $$dir dv/formal/srch.sby $$t > $$dir.log 2>&1; \
	took=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	if [ "$$status" = PASS ]; then case $$t in *cover) echo "formal: srch_$$t: PASS in $$took s, every cover reached";; \
	  take*) echo "formal: srch_$$t: PASS in $$took s, proved by k-induction";; \
	  *) echo "formal: srch_$$t: PASS in $$took s, bounded check to the depth of srch.sby";; esac; \
	  grep -h "Reached cover" $$dir/logfile.txt | sed 's/.*Reached/  reached/'; \
	else echo "formal: srch_$$t: FAILED ($${status:-no status}) after $$took s"; \
	  grep -E "summary|ERROR" $$dir/logfile.txt 2>/dev/null | tail -n 20; fail=1; fi;
endef

.PHONY: formal-srch formal-srch-batch formal-srch-faults
formal: formal-srch

formal-srch:
	@mkdir -p $(BUILD)/formal
	@fail=0; limit=$(FORMAL_LIMIT); for t in $(FORMAL_SRCH_TASKS); do $(formal_srch_task) done; \
	if ! $(VERILATOR) --binary --timing --assert -O1 -j $(JOBS) --top-module tb_srch_job \
	  --timescale 1ns/1ps -Wno-WIDTHTRUNC +define+FTH_SRCH_PROOF_SIZE -CFLAGS -O1 \
	  --Mdir $(BUILD)/formal/sva_tb_srch_job -o tb_srch_job $(FORMAL_SRCH_SVA) \
	  > $(BUILD)/formal/tb_srch_job_build.log 2>&1; then \
	  echo "formal: tb_srch_job: SVA build FAILED"; tail -n 30 $(BUILD)/formal/tb_srch_job_build.log; exit 1; fi; \
	for run in "1" "2 +log_stall"; do \
	  log=$(BUILD)/formal/tb_srch_job_$${run%% *}.log; \
	  $(BUILD)/formal/sva_tb_srch_job/tb_srch_job +seed=$$run > $$log 2>&1; rc=$$?; \
	  grep "^tb_srch_job:" $$log; \
	  if [ $$rc -eq 0 ] && grep -qx PASS $$log && ! grep -q "%Error" $$log; \
	  then echo "formal: tb_srch_job +seed=$$run: SVA run passed"; \
	  else echo "formal: tb_srch_job +seed=$$run: SVA run FAILED"; grep -m 10 "%Error" $$log; \
	    tail -n 5 $$log; fail=1; fi; \
	done; \
	[ $$fail -eq 0 ]

# Outside CI: the four batch statuses of the batch harness, which take about
# six minutes
formal-srch-batch:
	@mkdir -p $(BUILD)/formal
	@fail=0; limit=900; t=batch_cover; $(formal_srch_task) [ $$fail -eq 0 ]

# Outside CI: every planted fault of dv/formal/srch_faults.tsv on a copy
formal-srch-faults:
	bash dv/formal/srch_faults.sh $(BUILD)/srch_faults

# LAYOUT
# Every run of LAYOUT_RUNS in syn/config.mk, or the runs named in DESIGN,
# each from synthesis to the routed design and checked at both corners by
# syn/check_layout.py. Runs go side by side within the free memory.
.PHONY: pnr
pnr:
	bash syn/pnr.sh $(BUILD)/pnr $(DESIGN)
