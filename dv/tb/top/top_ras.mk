# RECOVERY AT THE TOP LEVEL
TOP_RAS_TESTS := ras_mem_flips,ras_winner_bits,ras_watchdog,ras_axi_errors,ras_quarantine,ras_reset,ras_soak,ras_enc_flips,ras_crc_flips,ras_llr_reads
TESTS += top_ras

# A close of a batch's bank while its end walk runs. CNT_LLR_ERR counts the
# walked candidates that end HYP_ABORTED, so it runs as a known issue of its
# own group.
TOP_CLOSE_TESTS := ras_close_walk

.PHONY: test-top_ras test-top_close

test-top_ras: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_RAS_TESTS)

test-top_close: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_CLOSE_TESTS)
