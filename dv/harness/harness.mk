# =============================================================================
# harness.mk : top-level Verilator tests of tqm_top
# =============================================================================

# -----------------------------------------------------------------------------
# Sources and folders
# -----------------------------------------------------------------------------
TOP_LIST      := dv/harness/tests.txt
TOP_DIR       ?= $(TEST_DIR)/top
TOP_STIM_DIR  ?= $(TOP_DIR)/stim
TOP_CASE_DIR  ?= dv/tests/cases
TOP_FILELISTS ?= rtl
TOP_MACROS    ?= rtl/common/macros/macros.f
TOP_MODEL_SRC := $(wildcard dv/model/*.cpp)
TOP_SOURCES   := $(filter-out %/tqm_model_run.cpp,$(wildcard dv/harness/*.cpp)) $(TOP_MODEL_SRC)
TOP_HEADERS   := $(wildcard dv/harness/*.h) $(wildcard dv/model/*.h)
TOP_JOBS      ?= $(shell nproc)
TOP_TEST_JOBS ?= 4
TOP_THREADS   ?= 1
TOP_SIM_DIR    = $(TOP_DIR)$(if $(cover_on),,/plain)$(if $(filter-out 1,$(TOP_THREADS)),/threads$(TOP_THREADS))
TOP_KNOWN     := $(TEST_DIR)/known.txt

# -O1 builds about a quarter faster than -O2 and simulates about 8% slower,
# which pays for a build that serves one short run, as in a mutant row. The
# level is not part of the build folder, so set it only in a fresh tree.
TOP_OPT       ?= -O2
VL_TOP_FLAGS   = --cc --exe --build -j $(TOP_JOBS) --assert -Wno-fatal \
                 --x-assign unique --x-initial unique --top-module $(TOP) \
                 -CFLAGS "$(TOP_OPT) -std=c++17 -I$(abspath dv/model) -I$(abspath dv/harness)" \
                 -MAKEFLAGS "OPT_FAST=$(TOP_OPT) OPT_SLOW=-O1 OPT_GLOBAL=$(TOP_OPT)"

# $(call top_field,TEST,COLUMN)
top_field = $(shell awk '$$1 == "$(1)" { print $$$(2) }' $(TOP_LIST))
top_options = $(shell awk '$$1 == "$(1)" { for (k = 6; k <= NF; k++) printf "%s ", $$k }' $(TOP_LIST))
top_tests = $(shell awk '!/^\#/ && NF && $$2 == "$(1)" { print $$1 }' $(TOP_LIST))

TOP_CI_TESTS    := $(call top_tests,ci)
TOP_KNOWN_TESTS := $(call top_tests,known)
TOP_LONG_TESTS  := $(call top_tests,long)
TOP_LONG_MEASURE := $(shell awk '!/^\#/ && $$2 == "long" && / --measure/ { print $$1 }' $(TOP_LIST))

.PHONY: test-top test-top-long

# -----------------------------------------------------------------------------
# Builds and stimulus
# -----------------------------------------------------------------------------
# A multithreaded simulator only pays on a host with idle cores, and it slows
# down by far more than its thread count when the host is oversubscribed.
$(TOP_SIM_DIR)/%/sim: $(TOP_FILELISTS)/%.f $(TOP_SOURCES) $(TOP_HEADERS) $(wildcard rtl/*/*.sv rtl/*/*/*.sv) \
                      $(if $(cover_on),$(COV_BIND) $(COV_DUMP))
	@mkdir -p $(TOP_SIM_DIR)/$*
	@# The generated makefile does not follow the harness and model headers, so
	@# their objects are removed whenever a source or header has changed.
	@rm -f $(TOP_SIM_DIR)/$*/obj/tqm_*.o
	verilator $(VL_TOP_FLAGS) $(cover_flags) $(if $(filter-out 1,$(TOP_THREADS)),--threads $(TOP_THREADS)) \
	  -f $< -f $(TOP_MACROS) $(cover_bind) -Mdir $(TOP_SIM_DIR)/$*/obj -o ../sim \
	  $(abspath $(TOP_SOURCES) $(if $(cover_on),$(COV_DUMP))) > $(TOP_SIM_DIR)/$*/build.log 2>&1 \
	  || { tail -40 $(TOP_SIM_DIR)/$*/build.log; exit 1; }

# Model alone on a stimulus folder, for tuning presets without the design
$(TOP_DIR)/model_run: dv/harness/tqm_model_run.cpp $(TOP_SOURCES) $(TOP_HEADERS)
	@mkdir -p $(TOP_DIR)
	$(CXX) -O2 -std=c++17 -Idv/model -Idv/harness -o $@ dv/harness/tqm_model_run.cpp \
	  dv/harness/tqm_program.cpp dv/harness/tqm_measure.cpp dv/harness/tqm_stimulus.cpp dv/harness/tqm_held.cpp \
	  $(TOP_MODEL_SRC)

# Long recovery cases on the model alone, with the harness's programming of
# each case and the sweep on where its test sets it. The sweep stays off in
# pullin_cross, which gives the range of the carrier loop on its own at 32-
# and 128-QAM. Outside CI.
MODEL_PULLIN     := pullin5 pullin18 pullin5_all_7n pullin5_all_7p pullin5_all_1n pullin5_all_1p \
                    pullin18_all_7 pullin18_all_1
MODEL_LONG       := mer256 $(MODEL_PULLIN) pullin_cross fm100k_1mbd fm100k_7mbd dropout echo_sweep
MODEL_LONG_SWEEP := $(MODEL_PULLIN) echo_sweep

.PHONY: model-long
model-long: $(TOP_DIR)/model_run $(MODEL_LONG:%=$(TOP_STIM_DIR)/%/manifest.txt)
	@for case in $(MODEL_LONG); do \
	  echo "== $$case"; \
	  $(TOP_DIR)/model_run $(TOP_STIM_DIR)/$$case --settle 20000 \
	    $(if $(MODEL_LONG_SWEEP),$$(case " $(MODEL_LONG_SWEEP) " in *" $$case "*) echo --sweep 1;; esac)) \
	    || exit 1; \
	done

# Lead of the impulse freeze: each burst case against its twin with the bursts
# far below the noise. Then the DCO coast through 40 and 100 us bursts at
# 7 MBd, and the long impulse case. Outside CI.
MODEL_BURST := burst_lead7 burst_lead1
MODEL_COAST := burst_coast7_40 burst_coast7 impulse

.PHONY: model-burst
model-burst: $(TOP_DIR)/model_run $(foreach case,$(MODEL_BURST),$(TOP_STIM_DIR)/$(case)/manifest.txt \
                                                                 $(TOP_STIM_DIR)/$(case)_quiet/manifest.txt) \
             $(MODEL_COAST:%=$(TOP_STIM_DIR)/%/manifest.txt)
	@for case in $(MODEL_BURST); do \
	  echo "== $$case"; \
	  $(TOP_DIR)/model_run $(TOP_STIM_DIR)/$$case --twin $(TOP_STIM_DIR)/$${case}_quiet || exit 1; \
	done
	@for case in $(MODEL_COAST); do \
	  echo "== $$case"; \
	  $(TOP_DIR)/model_run $(TOP_STIM_DIR)/$$case || exit 1; \
	done

# Band-edge check on the model alone: the quarter-turn locks of band_edge
# (channels 0 to 3, offload off) and band_edge18, the true locks of band_edge
# (channels 4 to 6), both kinds at low level in band_low (offload off) and the
# true locks under the strong reflection and the half-symbol echo. Prints the
# lock history of every channel. Outside CI.
MODEL_BAND            := band_edge band_low refl_lock1 refl_lock short_echo band_edge18
MODEL_BAND_NO_OFFLOAD := band_edge band_low
MODEL_BAND_DIR        ?= $(TOP_DIR)/band

.PHONY: model-band
model-band: $(TOP_DIR)/model_run $(MODEL_BAND:%=$(TOP_STIM_DIR)/%/manifest.txt)
	@mkdir -p $(MODEL_BAND_DIR)
	@for case in $(MODEL_BAND); do \
	  echo "== $$case"; \
	  $(TOP_DIR)/model_run $(TOP_STIM_DIR)/$$case \
	    $$(case " $(MODEL_BAND_NO_OFFLOAD) " in *" $$case "*) echo --set 5=0x1F0A0948;; esac) \
	    > $(MODEL_BAND_DIR)/$$case.txt || { cat $(MODEL_BAND_DIR)/$$case.txt; exit 1; }; \
	  grep -e ' first_lock ' $(MODEL_BAND_DIR)/$$case.txt || exit 1; \
	done

# Phase-jump cases on the model alone, and the jump rule replayed on traces of
# the floating-point receiver. Outside CI.
JUMP_CASES := phase_jump_ci phase_jump_frac_ci phase_jump_p90 phase_jump_m90 phase_jump_frac \
              phase_jump_fa phase_jump_fa31
JUMP_TRACE_DIR ?= $(TOP_DIR)/jump

.PHONY: model-jump jump-study
model-jump: $(TOP_DIR)/model_run $(JUMP_CASES:%=$(TOP_STIM_DIR)/%/manifest.txt)
	@for case in $(JUMP_CASES); do \
	  echo "== $$case"; \
	  $(TOP_DIR)/model_run $(TOP_STIM_DIR)/$$case --settle 5000 | grep -e '^channel' -e ' jumps ' || exit 1; \
	done

jump-study: $(JUMP_CASES:%=$(TOP_STIM_DIR)/%/manifest.txt)
	python3 dv/stim/tqm_jump_study.py trace $(JUMP_CASES:%=$(TOP_STIM_DIR)/%) --traces $(JUMP_TRACE_DIR) --jobs 3
	python3 dv/stim/tqm_jump_study.py table $(JUMP_CASES:%=$(TOP_STIM_DIR)/%) --traces $(JUMP_TRACE_DIR)

$(TOP_STIM_DIR)/%/manifest.txt: $(TOP_CASE_DIR)/%.toml dv/stim/tqm_stim.py
	python3 dv/stim/tqm_stim.py $< --out $(TOP_STIM_DIR)/$*

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A test builds its simulator and stimulus first, so a missing case file or a
# build error is recorded as an error of that test. A test with --measure runs
# under tqm_report.py, which fails it when an MER or SER target is missed.
top_build = $(MAKE) --no-print-directory $(TOP_SIM_DIR)/$(call top_field,$(1),3)/sim \
              $(TOP_STIM_DIR)/$(call top_field,$(1),4)/manifest.txt
top_run = $(if $(filter --measure,$(call top_options,$(1))), \
            python3 dv/harness/tqm_report.py --stim $(TOP_STIM_DIR) --run --) \
          $(TOP_SIM_DIR)/$(call top_field,$(1),3)/sim --test $(1) \
            --stim $(TOP_STIM_DIR)/$(call top_field,$(1),4) \
            --seed $(call top_field,$(1),5) $(call top_options,$(1)) \
            +verilator+rand+reset+2 +verilator+seed+$(call top_field,$(1),5) \
            $(call cover_file,top-$(1))

define top_test_rule
top-$(1):
	@$$(call run_test,top-$(1),$$(call top_build,$(1)),$$(call top_run,$(1)))
endef
$(foreach test,$(TOP_CI_TESTS) $(TOP_LONG_TESTS),$(eval $(call top_test_rule,$(test))))

# $(call known_test,NAME,BUILD_COMMAND,RUN_COMMAND)
# A known test records xfail in its own verdict file when missed targets are
# its only failures (exit status 3 of the harness and the report), and xpass
# when it passes. Any other outcome goes to the results file as well and fails
# make test.
define known_test
mkdir -p $(TEST_DIR)/top-$(1); \
rm -f $(TEST_DIR)/top-$(1)/coverage.dat $(TEST_DIR)/top-$(1)/verdict.txt; \
log=$(TEST_DIR)/top-$(1)/log.txt; \
if ! $(TIMEOUT) $(2) > $$log 2>&1; then \
  verdict=error; \
else \
  $(TIMEOUT) $(3) >> $$log 2>&1; status=$$?; \
  if [ $$status -eq 124 ]; then verdict=timeout; \
  elif [ $$status -eq 0 ] && grep -qx PASS $$log; then verdict=xpass; \
  elif [ $$status -eq 3 ] && grep -q '^TARGET MISSED' $$log; then verdict=xfail; \
  else verdict=fail; fi; \
fi; \
echo "$$verdict $(1)" | tee $(TEST_DIR)/top-$(1)/verdict.txt; \
case $$verdict in \
  xfail|xpass) ;; \
  *) echo "$$verdict top-$(1)" >> $(RESULTS); false ;; \
esac
endef

define top_known_rule
top-$(1):
	@$$(call known_test,$(1),$$(call top_build,$(1)),$$(call top_run,$(1)))
endef
$(foreach test,$(TOP_KNOWN_TESTS),$(eval $(call top_known_rule,$(test))))

# $(call top_batch,TESTS)
# The simulators and stimulus of a batch are made first, one at a time, so that
# tests running in parallel never make the same target. A build that fails
# here is tried again by each test that needs it, which records the error.
top_batch = $(MAKE) --no-print-directory -k COVER=$(COVER) \
              $(sort $(foreach test,$(1),$(TOP_SIM_DIR)/$(call top_field,$(test),3)/sim \
                                         $(TOP_STIM_DIR)/$(call top_field,$(test),4)/manifest.txt)); \
            $(MAKE) --no-print-directory -k -j$(TOP_TEST_JOBS) COVER=$(COVER) $(1:%=top-%)

# The longest tests start first, so that they do not trail behind the short
# ones: the two band-edge tests on the whole 60,000-symbol case and the
# 40,000-symbol low-level test, then the known tests.
TOP_FIRST := $(filter band_edge_ci band_pass_ci band_low_ci,$(TOP_CI_TESTS))

test-top:
	@$(call top_batch,$(TOP_FIRST) $(TOP_KNOWN_TESTS) $(filter-out $(TOP_FIRST),$(TOP_CI_TESTS))); \
	status=$$?; \
	cat /dev/null $(TOP_KNOWN_TESTS:%=$(TEST_DIR)/top-%/verdict.txt) > $(TOP_KNOWN); \
	exit $$status

# MER, SER and recovery runs, outside CI. The pull-in and false-lock runs of
# 420,000 symbols take about 30 minutes each.
TOP_LONG_TIMEOUT ?= 3600

# The long runs need no coverage data and run a plain build
test-top-long: COVER = 0
test-top-long:
	@mkdir -p $(TEST_DIR) && touch $(RESULTS)
	@export TEST_TIMEOUT=$(TOP_LONG_TIMEOUT); $(call top_batch,$(TOP_LONG_TESTS)); status=$$?; \
	python3 dv/harness/tqm_report.py --stim $(TOP_STIM_DIR) \
	  $(TOP_LONG_MEASURE:%=$(TEST_DIR)/top-%/log.txt) | tee $(TEST_DIR)/top-long-report.txt || status=1; \
	exit $$status
