VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
BUILD ?= build
JOBS ?= 4

COV_BUILD := $(BUILD)/coverage
COV_DATA := $(abspath $(COV_BUILD)/data)
COV_REPORT := $(COV_BUILD)/report
COV_TARGET := 90

# The model self-tests build no RTL module. They read only the packages, and
# their calls of package functions would mark RTL lines as covered, so their
# testbenches are built without coverage.
COV_PLAIN_TOPS := tb_vectors tb_model_dec tb_model_proof tb_srch_model
# The top-level groups go first to start the long tb_top build at once, and
# that build compiles on every core.
COV_TESTS := $(filter top_%,$(TESTS)) $(filter-out top_%,$(TESTS))

# Line and branch points and the cover points. Toggle coverage is not collected.
COV_FLAGS := --coverage-line --coverage-user $(abspath $(COV_BUILD)/exclusions.vlt)
COV_POINTS_ENGINE := dv/coverage/fth_cov_path.sv dv/coverage/fth_cov_crc.sv \
	dv/coverage/fth_cov_bits.sv dv/coverage/fth_cov_engine_bind.sv
COV_POINTS_TOP := $(COV_POINTS_ENGINE) dv/coverage/fth_cov_frz.sv dv/coverage/fth_cov_slot.sv \
	dv/coverage/fth_cov_top_bind.sv

.PHONY: coverage coverage-report

# COVERAGE RUN
# The builds depend on the exclusions and cover points through the generated
# configuration only, which their own rules do not list, so any change there
# starts every build afresh.
coverage:
	@mkdir -p $(COV_BUILD)
	@bash dv/coverage/exclusions.sh dv/coverage/exclusions $(COV_BUILD)/exclusions.new \
	  $(COV_BUILD)/exclusions.txt
	@stamp=$$(cat $(COV_BUILD)/exclusions.new $(COV_POINTS_TOP) $(COV_POINTS_ENGINE) \
	  dv/coverage/verilate.sh <(echo "$(COV_FLAGS) $(COV_PLAIN_TOPS)") | md5sum); \
	if [ "$$stamp" != "$$(cat $(COV_BUILD)/stamp 2>/dev/null)" ]; then \
	  echo "coverage: configuration changed, rebuilding every testbench"; \
	  find $(COV_BUILD) -mindepth 1 -maxdepth 1 ! -name 'exclusions.*' -exec rm -rf {} +; \
	  echo "$$stamp" > $(COV_BUILD)/stamp; \
	fi
	@mv -f $(COV_BUILD)/exclusions.new $(COV_BUILD)/exclusions.vlt
	@rm -rf $(COV_DATA) $(COV_REPORT)
	@mkdir -p $(COV_DATA) $(COV_REPORT)
	@start=$$(date +%s); \
	COVERAGE_VERILATOR="$(VERILATOR)" COVERAGE_FLAGS="$(COV_FLAGS)" COVERAGE_DATA="$(COV_DATA)" \
	COVERAGE_BIND_tb_top="$(COV_POINTS_TOP)" COVERAGE_BIND_tb_engine="$(COV_POINTS_ENGINE)" \
	COVERAGE_PLAIN="$(COV_PLAIN_TOPS)" \
	  $(MAKE) --no-print-directory test BUILD=$(COV_BUILD) JOBS=$(JOBS) TOP_BUILD_JOBS=$(JOBS) \
	  VERILATOR="bash $(abspath dv/coverage/verilate.sh)" \
	  TESTS="$(COV_TESTS)" | tee $(COV_REPORT)/tests.txt; \
	status=$$?; \
	echo "coverage: tests took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# MERGE AND REPORT
coverage-report:
	@bash dv/coverage/report.sh $(COV_DATA) $(COV_REPORT) $(COV_TARGET) "$(VERILATOR_COVERAGE)"
