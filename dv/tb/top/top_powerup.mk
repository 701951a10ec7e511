# POWER-UP STATE AT THE TOP LEVEL
# The stimulus seed stays fixed while +verilator+seed draws a new power-up
# state for each run. Outside CI.
POWERUP_SEEDS ?= 1 2 3 4 5 6 7 8
POWERUP_TESTS ?= net_smoke,al_levels
POWERUP_STIMULUS_SEED ?= 1
POWERUP_LOGS := $(BUILD)/powerup

.PHONY: test-powerup

test-powerup: top-build
	@mkdir -p $(POWERUP_LOGS)
	@pass=0; fail=0; for seed in $(POWERUP_SEEDS); do \
	  log=$(POWERUP_LOGS)/seed_$$seed.log; \
	  if $(TOP_BUILD)/tb_top +verilator+seed+$$seed +verilator+rand+reset+2 +SEED=$(POWERUP_STIMULUS_SEED) \
	       +TEST=$(POWERUP_TESTS) > $$log 2>&1 && grep -q "^tb_top: [0-9]* passed, 0 failed" $$log; \
	  then pass=$$((pass+1)); echo "test-powerup: power-up seed $$seed: passed"; \
	  else fail=$$((fail+1)); echo "test-powerup: power-up seed $$seed: FAILED, log $$log"; \
	    grep -E "FAIL|Error|fatal" $$log | head -n 10; fi; \
	done; \
	echo "test-powerup: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]
