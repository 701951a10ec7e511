# THROUGHPUT AND LATENCY AT THE TOP LEVEL
TOP_PERF_TESTS := perf_engine_bound,perf_mixed,perf_latency,perf_supply,perf_load_contention
TESTS += top_perf

.PHONY: test-top_perf

test-top_perf: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_PERF_TESTS)
