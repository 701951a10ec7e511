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

# UNIT TESTBENCHES
# Each dv/tb/<name>/<name>.mk provides the target test-<name>.
TESTS := mem vectors model model_proof frz llr csr dma srch_model path path_proof crc crc_proof engine engine_proof srch enc rm ras top_main top_reset
# Tests that fail today. They run after the others and report, and README
# lists them.
KNOWN_FAIL :=

-include $(wildcard dv/tb/*/*.mk)
-include dv/coverage/coverage.mk

# Testbench fragments with their own target names
build-model: model-build
test-model: model

# Top-level test groups; the others are in dv/tb/top/*.mk
TOP_MAIN_TESTS := selfcheck,al_levels,dci_sizes,random,overlap,illegal,decerr,late_llrs,llr_errors,abort,ingest_rate,throughput
build-top: top-build
test-top_main: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_MAIN_TESTS)
test-top_reset: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=reset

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
          fth_top:rtl/fth_top.f
# Builds at the proof size of fth_pkg (list size 4, N = 16), top:file list:proof
PROOF_BUILDS := fth_path:rtl/fth_path_crc.f:proof \
                fth_crc:rtl/fth_path_crc.f:proof \
                fth_pe:rtl/fth_engine.f:proof

.PHONY: all lint test elab vectors cycles mutants mutants-draw formal test-coverage clean

all: lint test elab

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	@fail=0; for b in $(BUILDS) $(PROOF_BUILDS); do IFS=: read -r top list size <<< "$$b"; \
	  name=$$top$${size:+_$$size}; defines=$${size:+-DFTH_PROOF_SIZE}; \
	  if [ ! -f $$list ]; then echo "lint: $$name: missing $$list"; fail=1; continue; fi; \
	  if $(VERILATOR) --lint-only -Wall -Wno-MULTITOP $$defines --top-module $$top -f dv/lint/verilator.vlt.f \
	       -f $$list -f rtl/fth_mem_sim.f > $(BUILD)/lint/$$name.verilator.log 2>&1; \
	  then echo "lint: $$name: verilator clean"; \
	  else echo "lint: $$name: verilator FAILED"; cat $(BUILD)/lint/$$name.verilator.log; fail=1; fi; \
	  if $(SLANG) --quiet -Werror $$defines --top $$top -f $$list -f rtl/fth_mem_sim.f > $(BUILD)/lint/$$name.slang.log 2>&1; \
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

run-%:
	@rm -f $(BUILD)/logs/$*.ok
	@if $(MAKE) --no-print-directory test-$* > $(BUILD)/logs/$*.log 2>&1; \
	then touch $(BUILD)/logs/$*.ok; fi; true

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	@test -d $(FLOW_HOME)/platforms/asap7/lib/NLDM || { echo "elab: ASAP7 platform not found at $(FLOW_HOME)"; exit 1; }
	@fail=0; for b in $(BUILDS) $(PROOF_BUILDS); do IFS=: read -r top list size <<< "$$b"; \
	  name=$$top$${size:+_$$size}; \
	  if TOP=$$top LIST=$$list DEFINES="$${size:+-D FTH_PROOF_SIZE}" LIBDIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM \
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

formal:
	@mkdir -p $(BUILD)/formal
	@fail=0; for p in $(FORMAL_PROJECTS); do \
	  case $$p in ptr) tasks="$(FORMAL_TASKS_ptr)";; frame) tasks="$(FORMAL_TASKS_frame)";; \
	    job) tasks="$(FORMAL_TASKS_job)";; *) echo "formal: $$p: no task list"; fail=1; continue;; esac; \
	  for t in $$tasks; do \
	    dir=$(BUILD)/formal/$${p}_$$t; rm -rf $$dir; \
	    timeout 300 sby -f -d $$dir dv/formal/$$p.sby $$t > $$dir.log 2>&1; \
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

clean:
	rm -rf $(BUILD)

# CI: the README's test command
ci: lint elab test-coverage mutants-ci formal

# The plain tests and the coverage run build their testbenches apart, so they
# run side by side and the coverage output is summed up after the tests.
test-coverage:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory coverage > $(BUILD)/coverage.log 2>&1 & pid=$$!; \
	$(MAKE) --no-print-directory test; status=$$?; \
	wait $$pid || status=1; \
	grep -E '^coverage:|^test .*FAILED|passed, [0-9]+ failed' $(BUILD)/coverage.log || status=1; \
	echo "coverage log: $(BUILD)/coverage.log, report: $(BUILD)/coverage/report"; \
	exit $$status

mutants-ci:
	bash dv/mutants/run.sh $(BUILD)/mutants ci

# SYNTHESIS
# DESIGN names units of syn/config.mk to run in turn, otherwise every unit runs.
.PHONY: synth
synth:
	bash syn/synth.sh $(BUILD)/synth $(DESIGN)

# LAYOUT
# DESIGN names runs of syn/config.mk, taken in turn from synthesis to the
# routed design and checked at both corners by syn/check_layout.py.
.PHONY: pnr
pnr:
	bash syn/pnr.sh $(BUILD)/pnr $(DESIGN)
