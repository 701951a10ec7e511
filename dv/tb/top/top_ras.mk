# RECOVERY AT THE TOP LEVEL
TOP_RAS_TESTS := ras_mem_flips,ras_winner_bits,ras_watchdog,ras_axi_errors,ras_quarantine,ras_reset,ras_soak,ras_enc_flips,ras_crc_flips,ras_llr_reads,ras_close_walk,ras_long_batch,ras_engine_off,ras_wdog_result
TESTS += top_ras

.PHONY: test-top_ras

test-top_ras: top-build
	$(MAKE) --no-print-directory test-top TOP_TEST=$(TOP_RAS_TESTS)
