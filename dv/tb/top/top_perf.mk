# THROUGHPUT AND LATENCY AT THE TOP LEVEL
TOP_PERF_TESTS := perf_engine_bound,perf_mixed,perf_latency,perf_supply
TESTS += top_perf

# Four idle engines loading four candidates of one bank, in a run of its own
TOP_LOAD_TESTS := perf_load_contention
TESTS += top_load

.PHONY: test-top_perf test-top_load

test-top_perf: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_PERF_TESTS)

test-top_load: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_LOAD_TESTS)
