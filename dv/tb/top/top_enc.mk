# ENCODE PATH AT THE TOP LEVEL
TOP_ENC_TESTS := enc_selfcheck,enc_vectors,enc_illegal,enc_axi_err,enc_abort,enc_with_search,enc_throughput,enc_ring_full,enc_status_wait,enc_status_chain,enc_disable,enc_abort_wait
TESTS += top_enc

.PHONY: test-top_enc enc-sweep

test-top_enc: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_ENC_TESTS)

# Random legal jobs against the model, outside CI
ENC_SWEEP_JOBS ?= 5000
enc-sweep: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=enc_sweep \
		TOP_RUN_FLAGS="$(TOP_RUN_FLAGS) +ENC_SWEEP_JOBS=$(ENC_SWEEP_JOBS)"
