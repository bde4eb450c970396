# =============================================================================
# coverage.mk : line, branch and cover point coverage
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
COV_DIR        ?= build/cover
COV_THRESHOLD  := 90
COV_EXCLUDE    := dv/coverage/exclusions.txt
COV_SCRIPT     := dv/coverage/tqm_cover_report.py
COV_RESULTS    := $(COV_DIR)/runs.txt
COV_RUNS       := $(TOP_CI_TESTS:%=top-%) $(UNIT_TBS:%=vl-%)

# COV_REUSE=1 takes the data that make test has just left in TEST_DIR, as
# make ci does. Otherwise the runs are made here first.
COV_REUSE      ?= 0

.PHONY: coverage cover-runs

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# The same runs as make test, less the simulator's unit runs and the known
# tests, each with its verdict in the results file of make test.
cover-runs:
	@mkdir -p $(TEST_DIR) && rm -f $(RESULTS) && touch $(RESULTS)
	@status=0; \
	$(MAKE) --no-print-directory -k COVER=1 $(UNIT_TBS:%=tb-vl-%) || status=1; \
	$(call top_batch,$(TOP_CI_TESTS)) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
# Data of a run that failed its own checks is still merged, so that the report
# shows what the runs reached, but the target fails. A run with no verdict or
# no data fails it as well.
coverage:
	@start=$$(date +%s); status=0; \
	if [ "$(COV_REUSE)" != 1 ]; then $(MAKE) --no-print-directory cover-runs COVER=1 || status=1; fi; \
	mkdir -p $(COV_DIR); \
	rm -rf $(COV_DIR)/merged.dat $(COV_DIR)/annotated $(COV_DIR)/report.txt; \
	awk 'NR == FNR { want[$$1]; next } ($$2 in want)' <(printf '%s\n' $(COV_RUNS)) \
	  $(RESULTS) > $(COV_RESULTS) || status=1; \
	data=$$(for run in $(COV_RUNS); do \
	  [ -f $(TEST_DIR)/$$run/coverage.dat ] && echo $(TEST_DIR)/$$run/coverage.dat; done); \
	if [ -n "$$data" ]; then \
	  verilator_coverage --write $(COV_DIR)/merged.dat $$data > $(COV_DIR)/merge.log 2>&1 || status=1; \
	  verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 \
	    $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 || status=1; \
	fi; \
	python3 $(COV_SCRIPT) --data $(COV_DIR)/merged.dat --runs $(COV_RESULTS) \
	  --run-dir $(TEST_DIR) --expect "$(COV_RUNS)" --exclusions $(COV_EXCLUDE) \
	  --points $(COV_BIND) --threshold $(COV_THRESHOLD) \
	  --seconds $$(( $$(date +%s) - start )) --out $(COV_DIR)/report.txt || status=1; \
	cat $(COV_DIR)/report.txt 2>/dev/null || status=1; \
	exit $$status
