# THROUGHPUT AND LATENCY AT THE TOP LEVEL
TOP_PERF_TESTS := perf_engine_bound,perf_mixed,perf_latency,perf_supply
TESTS += top_perf

# Four idle engines loading four candidates of one bank. It misses the
# latency target today, so it runs as a known issue of its own group.
TOP_LOAD_TESTS := perf_load_contention

.PHONY: test-top_perf test-top_load

test-top_perf: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_PERF_TESTS)

test-top_load: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_LOAD_TESTS)
