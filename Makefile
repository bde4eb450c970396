# =============================================================================
# Makefile : build, lint and test targets
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -o pipefail -c

include tools/tools.mk
include tools/pnr.mk

# -----------------------------------------------------------------------------
# Design and builds
# -----------------------------------------------------------------------------
TOP        ?= tqm_top
BUILDS     := tqm tqm_nocross tqm_nosnap
CLOCK_GATE ?=
RESET      := rst_n
MACROS_F   := rtl/common/macros/macros.f
MACRO_MODELS := $(filter %.sv,$(shell cat $(MACROS_F)))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_TBS     ?= ctx tim eq car slc rcv agc sup
SEED         ?= 1
TEST_TIMEOUT ?= 900
TB_DIR       := dv/tb
TEST_DIR     ?= build/test
RESULTS      := $(TEST_DIR)/results.txt
TIMEOUT      := timeout $(TEST_TIMEOUT)

VL_TB_FLAGS := --binary --timing --assert -Wno-fatal \
               --x-assign unique --x-initial unique

# The Verilator builds of the tests carry line, branch and cover-point
# coverage, and every run writes its data beside its log, so that make
# coverage merges what make test ran instead of building and running it all
# again. COVER=0 builds without it, in folders of their own.
COVER      ?= 1
COV_FLAGS  := --coverage-line --coverage-user
COV_BIND   := dv/coverage/tqm_cover.sv
COV_DUMP   := dv/coverage/tqm_cover_dump.cpp
cover_on    = $(filter 1,$(COVER))
cover_flags = $(if $(cover_on),$(COV_FLAGS))
cover_bind  = $(if $(cover_on),$(COV_BIND))
# $(call cover_file,RUN)
cover_file  = $(if $(cover_on),+verilator+coverage+file+$(TEST_DIR)/$(1)/coverage.dat)

# -----------------------------------------------------------------------------
# Synthesis, ASAP7 slow corner
# -----------------------------------------------------------------------------
PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR       := $(PLATFORM_DIR)/lib/NLDM
CELL_LIBS     := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
                   AO_RVT_SS_nldm_211120.lib.gz \
                   INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz \
                   SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz)
RAM_MACROS    ?= fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64
MACRO_LIBS    := $(RAM_MACROS:%=$(LIB_DIR)/%.lib)
DONT_USE      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC           := syn/$(TOP).sdc
SYNTH_DIR     := build/synth
SYNTH_THREADS ?= 8

.PHONY: ci lint lint-verible lint-doc test test-units test-top elab formal synth synth-area pnr pnr-hold mutants

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------
# Every step runs even after a failure, so that one run reports all of them.
# Each step closes with its verdict and wall-clock seconds, and the last line
# counts the steps. Every step may use all CI_JOBS cores. The coverage step
# merges the data that the test step has just written.
CI_JOBS ?= $(shell nproc)

ci:
	@passed=0; failed=0; \
	for step in lint test elab formal coverage mutants; do \
	  start=$$SECONDS; \
	  if $(MAKE) --no-print-directory -k -j$(CI_JOBS) $$step COV_REUSE=1 \
	       TOP_TEST_JOBS=$(CI_JOBS) MUTANT_JOBS=$(CI_JOBS); \
	  then passed=$$((passed + 1)); verdict=passed; \
	  else failed=$$((failed + 1)); verdict=failed; fi; \
	  echo "ci: step $$step $$verdict in $$((SECONDS - start)) s"; \
	done; \
	echo "$$passed passed, $$failed failed in $$SECONDS s"; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(BUILDS:%=lint-%) lint-verible lint-doc

# Every file parses and is in Verible's layout. A hand-aligned table is fenced
# by verilog_format off and on comments.
SV_FILES := $(sort $(wildcard rtl/*/*.sv dv/*/*.sv dv/*/*/*.sv))

lint-verible:
	verible-verilog-syntax $(SV_FILES)
	@status=0; for file in $(SV_FILES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not in Verible layout: $$file"; status=1; }; \
	done; exit $$status

# Every document parses without a warning
lint-doc:
	python3 dv/lint/check_docs.py $(wildcard doc/*.rst doc/*/*.rst tools/*.rst)

lint-%: rtl/%.f
	verilator --lint-only -Wall dv/lint/waivers.vlt -f $(MACROS_F) -f $< --top-module $(TOP)
	slang -q -Wextra -Wconversion -Wunused -Werror -f dv/lint/waivers.f -f $(MACROS_F) -f $< \
	  --top $(TOP)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# $(call run_test,NAME,BUILD_COMMAND,RUN_COMMAND)
# A test passes when its run exits 0 and prints a line "PASS". A build error
# or a time-out is recorded apart from a failure, and both count as failed.
define run_test
mkdir -p $(TEST_DIR)/$(1); \
rm -f $(TEST_DIR)/$(1)/coverage.dat; \
log=$(TEST_DIR)/$(1)/log.txt; \
if ! $(TIMEOUT) $(2) > $$log 2>&1; then \
  verdict=error; \
else \
  $(TIMEOUT) $(3) >> $$log 2>&1; status=$$?; \
  if [ $$status -eq 124 ]; then verdict=timeout; \
  elif [ $$status -eq 0 ] && grep -qx PASS $$log; then verdict=pass; \
  else verdict=fail; fi; \
fi; \
echo "$$verdict $(1)" | tee -a $(RESULTS); \
[ $$verdict = pass ]
endef

test:
	@mkdir -p $(TEST_DIR) && rm -f $(RESULTS) && touch $(RESULTS)
	@$(MAKE) --no-print-directory -k test-units test-top xreset-rtl; status=$$?; \
	passed=$$(grep -c '^pass ' $(RESULTS)); \
	failed=$$(grep -c -v '^pass ' $(RESULTS)); \
	if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ]

test-units: $(foreach unit,$(UNIT_TBS),tb-vl-$(unit) tb-sim-$(unit))

tb-vl-%:
	@$(call run_test,vl-$*, \
	  verilator $(VL_TB_FLAGS) $(cover_flags) -f $(TB_DIR)/$*/tb.f $(cover_bind) --top-module tqm_$*_tb \
	    -Mdir $(TEST_DIR)/vl-$*/obj$(if $(cover_on),,-plain) -o sim, \
	  $(TEST_DIR)/vl-$*/obj$(if $(cover_on),,-plain)/sim +verilator+rand+reset+2 \
	    +verilator+seed+$(SEED) $(call cover_file,vl-$*))

tb-sim-%:
	@$(call run_test,sim-$*, \
	  $(call sim_check,$(TB_DIR)/$*/tb.f,tqm_$*_tb), \
	  $(call sim_run,$(TB_DIR)/$*/tb.f,tqm_$*_tb,$(SEED),tqm_$*))

# Top-level tests (test-top)
include dv/harness/harness.mk

# Line, branch and cover-point coverage (coverage)
include dv/coverage/coverage.mk

# -----------------------------------------------------------------------------
# Synthesis lint of the default build
# -----------------------------------------------------------------------------
elab: $(BUILDS:%=elab-%)

elab-%: rtl/%.f
	@mkdir -p build/elab
	@$(call synth_lint,$<,$(TOP),$(CLOCK_GATE),build/elab/$*.log,$(MACRO_MODELS))

# -----------------------------------------------------------------------------
# Formal proofs of the context store
# -----------------------------------------------------------------------------
# CI proves every property group at two and at three channels, each group as
# a task of its own, the longest first. Each task has its own work folder and status database,
# because tasks that share a prefix also share the database and break each
# other's runs.
FORMAL_GROUPS  := seg5 issue seg3 seg4 seg2 seg0 seg7 seg8 seg1 seg6 saved
FORMAL_TASKS   ?= $(foreach channels,ch3 ch2,$(FORMAL_GROUPS:%=$(channels)_%))
FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 3600

formal: $(FORMAL_TASKS:%=formal-%)

formal-%:
	@rm -rf $(FORMAL_DIR)/$* && mkdir -p $(FORMAL_DIR)/$*
	@start=$$SECONDS; \
	timeout $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_DIR)/$*/tqm_ctx dv/formal/tqm_ctx.sby $* \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; echo "$*: $$(tail -1 $(FORMAL_DIR)/$*.log) in $$((SECONDS - start)) s"; \
	grep -q 'DONE (PASS' $(FORMAL_DIR)/$*.log && [ $$status -eq 0 ]

# -----------------------------------------------------------------------------
# Synthesis, outside CI
# -----------------------------------------------------------------------------
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	SYNTH_TOP=$(TOP) SYNTH_SDC=$(SDC) SYNTH_FILE_LIST=rtl/tqm.f \
	SYNTH_LIBS="$(CELL_LIBS) $(MACRO_LIBS)" SYNTH_MACROS="$(RAM_MACROS) $(SYNTH_BOXES)" \
	SYNTH_DONT_USE="$(DONT_USE)" SYNTH_RESET=$(RESET) \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_OUT_DIR=$(SYNTH_DIR) SYNTH_KEEP="$(SYNTH_KEEP)" \
	SYNTH_STAGES="$(SYNTH_STAGES)" SYNTH_PARAMETERS="$(SYNTH_PARAMETERS)" \
	SYNTH_BOXES_BY_PARAMETERS=$(if $(SYNTH_BOXES),1,0) \
	$(synth_run) 2>&1 | tee $(SYNTH_DIR)/synth.log

# Area of each unit, from a run that keeps the units apart. Its slack and
# cell count are not those of make synth, which flattens the design.
SYNTH_UNITS := tqm_reg tqm_ctx tqm_car_mix tqm_tim tqm_agc tqm_eq tqm_car tqm_slc tqm_sup

# A unit synthesized as its own top is given the parameters that the top level
# sets, which for the context store are the segment widths of the unit packages.
# Its interface ports still take the default width of their interface, so
# such a unit is narrower than the one in the design.
UNIT_PARAMETERS_tqm_ctx := TimW=120 LineW=736 AgcW=195 EqW=105 EqLineW=992 \
                           CoefRowW=1920 CarW=751 SlcW=86 SupW=54

synth-area:
	@$(MAKE) --no-print-directory synth SYNTH_DIR=build/synth_area SYNTH_KEEP="$(SYNTH_UNITS)"

# -----------------------------------------------------------------------------
# Layout, outside CI
# -----------------------------------------------------------------------------
# Each block in PNR_BLOCKS is synthesized on its own and taken to a routed
# layout by the stock ASAP7 flow, from one config and the SDC of the top.
# The top level keeps the units of PNR_KEEP as modules through synthesis and
# layout, so that eq-routed can prove each routed unit in place.
PNR_BLOCKS ?= $(TOP)
PNR_KEEP   ?= $(SYNTH_UNITS)
PNR_DIR    := build/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES  ?= 4

# Every block is taken as far as it goes before the check reads them all.
# make pnr fails if a block failed or did not run, whatever the check found.
pnr:
	@$(MAKE) --no-print-directory -k $(PNR_BLOCKS:%=pnr-%); status=$$?; \
	python3 syn/pnr/pnr_report.py $(PNR_BLOCKS:%=$(PNR_DIR)/%); report=$$?; \
	[ $$status -eq 0 ] && [ $$report -eq 0 ]

# The results of an earlier run are removed before any step, so that a run
# that stops early leaves nothing for the check to read.
pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@$(MAKE) --no-print-directory synth TOP=$* SDC=$(SDC) SYNTH_DIR=$(PNR_DIR)/$*/synth \
	  SYNTH_THREADS=$(PNR_CORES) SYNTH_PARAMETERS="$(UNIT_PARAMETERS_$*)" \
	  SYNTH_KEEP="$(if $(filter $(TOP),$*),$(PNR_KEEP))" SYNTH_STAGES=$(PNR_DIR)/$*/synth/stages > /dev/null
	@mkdir -p $(PNR_DIR)/$*/flow
	@echo "pnr: $* started"
	@start=$$SECONDS; \
	$(call pnr_run,$*,$(PNR_DIR)/$*/synth/$*.v,$(SDC),$(PNR_DIR)/$*/flow,$(RAM_MACROS),$(PNR_CONFIG),$(PNR_CORES),$(PNR_DIR)/$*/flow.log); \
	status=$$?; echo "$$((SECONDS - start))" > $(PNR_DIR)/$*/seconds.txt; \
	echo "$$status" > $(PNR_DIR)/$*/status.txt; \
	[ $$status -ne 0 ] || cp $(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/routed.v; \
	echo "pnr: $* flow exit $$status after $$((SECONDS - start)) s"; exit $$status

# make pnr-hold reads the earliest path through a sample of the hold buffers
# of a finished layout and counts them by the kind of their start and end.
pnr-hold: $(PNR_BLOCKS:%=pnr-hold-%)

pnr-hold-%:
	@$(call pnr_script,$*,$(PNR_DIR)/$*/flow,$(PNR_CONFIG),syn/pnr/hold_paths.tcl,$(PNR_DIR)/$*/hold.log)
	@cat $(PNR_DIR)/$*/flow/reports/asap7/$*/base/pnr_hold_paths.txt

# -----------------------------------------------------------------------------
# Netlist equivalence, outside CI
# -----------------------------------------------------------------------------
# make eq synthesizes the design with its inner stages and the reference, then
# proves the netlist equal to the RTL. Another netlist, such as the routed one,
# is proved by the same command with EQ_NETLIST, and with EQ_HINTS naming the
# stages of the synthesis it came from. Inputs from elsewhere are copied into
# the check's folder, because the checker reads no path through a link.
EQ_DIR     ?= build/eq
EQ_IN      := $(EQ_DIR)/in
EQ_NETLIST ?= $(EQ_IN)/$(TOP).v
EQ_HINTS   ?= $(EQ_IN)/stages
EQ_BUDGET  ?= 5400
EQ_THREADS ?= 3
EQ_RSS_GB  ?= 10
EQ_UNSET   ?=
EQ_OWN      = $(if $(filter $(EQ_IN)/%,$(1)),$(1),$(EQ_IN)/given/$(notdir $(1)))
EQ_CAND    := $(call EQ_OWN,$(EQ_NETLIST))
EQ_GUIDE   := $(if $(EQ_HINTS),$(call EQ_OWN,$(EQ_HINTS)))

.PHONY: eq eq-synth gate gate-list-check xreset xreset-rtl xreset-gate

$(EQ_IN)/$(TOP).v $(EQ_IN)/$(TOP).ref.v &: rtl/tqm.f $(SDC) $(wildcard rtl/*/*.sv)
	@$(MAKE) --no-print-directory synth SYNTH_DIR=$(EQ_IN) SYNTH_STAGES=$(EQ_IN)/stages \
	  SYNTH_THREADS=$(EQ_THREADS)

eq-synth: $(EQ_IN)/$(TOP).v

eq: $(EQ_IN)/$(TOP).ref.v
	@rm -rf $(EQ_IN)/given
	@$(if $(filter-out $(EQ_CAND),$(EQ_NETLIST)),mkdir -p $(EQ_IN)/given && cp -L $(EQ_NETLIST) $(EQ_CAND))
	@$(if $(filter-out $(EQ_GUIDE),$(EQ_HINTS)),mkdir -p $(EQ_IN)/given && cp -rL $(EQ_HINTS) $(EQ_GUIDE))
	@echo "eq: $(EQ_NETLIST), $$(grep -c -E '^ +[A-Za-z_][A-Za-z0-9_]* +[^ ]+ *\(' $(EQ_CAND)) cell instances"
	@start=$$SECONDS; \
	( $(call eq_run,$(EQ_DIR),$(TOP),$(EQ_IN:$(EQ_DIR)/%=%)/$(TOP).ref.v, \
	    $(EQ_CAND:$(EQ_DIR)/%=%),$(EQ_GUIDE:$(EQ_DIR)/%=%),$(abspath $(CELL_LIBS) $(MACRO_LIBS)), \
	    clk,$(EQ_BUDGET),$(EQ_THREADS),$(RESET),$(EQ_RSS_GB),$(EQ_UNSET)) ); status=$$?; \
	echo "eq: exit $$status after $$((SECONDS - start)) s"; \
	[ $$status -eq 0 ]

# make eq-units proves the design one unit of SYNTH_UNITS at a time. Each run
# synthesizes the top level with every other unit as a black box, so the unit
# under proof keeps the parameters and interface widths that the top level
# gives it. The row top has all the units as boxes. Boxes are compared at their
# pins. The netlists proved are not the flat netlist of make synth, which
# optimises across the unit boundaries.
EQ_UNITS      ?= $(SYNTH_UNITS) top
EQ_UNITS_DIR  := build/eq_units
EQ_UNIT_RUN    = $(MAKE) --no-print-directory eq SDC=$(SDC) EQ_DIR=$(EQ_UNITS_DIR)/$(1) \
                 SYNTH_BOXES="$(filter-out $(1),$(SYNTH_UNITS))"
EQ_UNIT_FORMAT := '%-12s %8s  %-20s %7s\n'

# $(call EQ_ROW,UNIT,DIR,COMMAND) runs one proof and adds its row to the table
EQ_ROW = log=$(2)/$(1).log; \
         ( $(3) ) > $$log 2>&1; status=$$?; \
         cells=$$(sed -n 's/^eq: .*, \([0-9]*\) cell instances$$/\1/p' $$log); \
         code=$$(sed -n 's/^eq: exit \([0-9]*\) after.*/\1/p' $$log); \
         seconds=$$(sed -n 's/^eq: exit [0-9]* after \([0-9]*\) s$$/\1/p' $$log); \
         if [ $$status -eq 0 ]; then result=pass; \
         elif [ -n "$$code" ]; then result="fail, exit $$code"; \
         else result="fail, no check"; fi; \
         printf $(EQ_UNIT_FORMAT) $(1) "$${cells:--}" "$$result" "$${seconds:--}" \
           | tee -a $(2)/table.txt

.PHONY: eq-units eq-routed
eq-units:
	@mkdir -p $(EQ_UNITS_DIR)
	@rm -f $(EQ_UNITS_DIR)/table.txt
	@$(foreach unit,$(EQ_UNITS),$(call EQ_ROW,$(unit),$(EQ_UNITS_DIR),$(call EQ_UNIT_RUN,$(unit)));) true
	@echo; printf $(EQ_UNIT_FORMAT) unit cells result seconds; cat $(EQ_UNITS_DIR)/table.txt
	@! grep -q ' fail, ' $(EQ_UNITS_DIR)/table.txt

# make eq-routed proves the routed netlist of make pnr the same way, unit by
# unit. The routed netlist keeps the units as modules, so each proof takes the
# routed top level and the routed unit, with the other units cut out and
# named as the boxes of the reference. The top row proves the routed top level
# over all nine boxes. The hints are the stages of the synthesis that made the
# reference of each piece. The stages of make pnr's synthesis have no boxes,
# so the checker could not use them, and without hints it found no proof of
# tqm_car within its budget.
EQ_ROUTED_DIR     := build/eq_routed
EQ_ROUTED_NETLIST ?= $(PNR_DIR)/$(TOP)/routed.v
EQ_ROUTED_RUN      = test -f $(EQ_ROUTED_NETLIST) || { echo "eq-routed: no $(EQ_ROUTED_NETLIST)"; exit 1; }; \
                     $(MAKE) --no-print-directory eq-synth SDC=$(SDC) EQ_DIR=$(EQ_ROUTED_DIR)/$(1) \
                       SYNTH_BOXES="$(filter-out $(1),$(SYNTH_UNITS))" > /dev/null && \
                     python3 syn/unit_netlist.py $(EQ_ROUTED_NETLIST) \
                       $(EQ_ROUTED_DIR)/$(1)/in/$(TOP).ref.v.boxes $(TOP) $(EQ_ROUTED_DIR)/$(1)/routed.v && \
                     $(MAKE) --no-print-directory eq SDC=$(SDC) EQ_DIR=$(EQ_ROUTED_DIR)/$(1) \
                       SYNTH_BOXES="$(filter-out $(1),$(SYNTH_UNITS))" \
                       EQ_NETLIST=$(EQ_ROUTED_DIR)/$(1)/routed.v EQ_HINTS=$(EQ_ROUTED_DIR)/$(1)/in/stages

eq-routed:
	@mkdir -p $(EQ_ROUTED_DIR)
	@rm -f $(EQ_ROUTED_DIR)/table.txt
	@$(foreach unit,$(EQ_UNITS),$(call EQ_ROW,$(unit),$(EQ_ROUTED_DIR),$(call EQ_ROUTED_RUN,$(unit)));) true
	@echo; printf $(EQ_UNIT_FORMAT) unit cells result seconds; cat $(EQ_ROUTED_DIR)/table.txt
	@! grep -q ' fail, ' $(EQ_ROUTED_DIR)/table.txt

# -----------------------------------------------------------------------------
# Gate-level tests, outside CI but for the RTL run of the reset test
# -----------------------------------------------------------------------------
# The netlist runs with the cell models of the kit and the macro models.
# make gate runs one top-level test on the netlist with the harness and model
# of make test. GATE_OPTIONS go after the test's own options, so a shorter run
# is asked for with the harness's --samples and nothing else.
GATE_DIR     := build/gate
GATE_NETLIST ?= $(EQ_IN)/$(TOP).v
GATE_TEST    ?= smoke16
GATE_OPTIONS ?=
CELL_MODEL_DIR := $(PLATFORM_DIR)/verilog/stdcell
CELL_MODELS  := $(wildcard $(CELL_MODEL_DIR)/*RVT*.v) $(CELL_MODEL_DIR)/empty.v
XRESET_TB    := dv/tb/gate/tqm_xreset_tb.sv

# The list is rewritten only when it changes, so that another netlist rebuilds
# the harness and the same one does not.
$(GATE_DIR)/netlist.f: $(GATE_NETLIST) $(MACROS_F) gate-list-check
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(abspath $(CELL_MODELS) $(MACRO_MODELS) $(GATE_NETLIST)) > $@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

gate-list-check:

$(GATE_DIR)/sim: $(GATE_DIR)/netlist.f $(TOP_SOURCES) $(TOP_HEADERS)
	@rm -rf $(GATE_DIR)/obj
	$(call sim_verilate,$(VL_TOP_FLAGS) -o ../sim,$(GATE_DIR)/netlist.f,$(GATE_DIR)/obj, \
	  $(abspath $(TOP_SOURCES)),$(GATE_DIR)/build.log) || { tail -40 $(GATE_DIR)/build.log; exit 1; }

gate: $(GATE_DIR)/sim $(TOP_STIM_DIR)/$(call top_field,$(GATE_TEST),4)/manifest.txt
	@start=$$SECONDS; \
	$(GATE_DIR)/sim --test $(GATE_TEST) --stim $(TOP_STIM_DIR)/$(call top_field,$(GATE_TEST),4) \
	  --seed $(call top_field,$(GATE_TEST),5) $(call top_options,$(GATE_TEST)) $(GATE_OPTIONS) \
	  +verilator+rand+reset+2 +verilator+seed+$(call top_field,$(GATE_TEST),5) \
	  > $(GATE_DIR)/log.txt 2>&1; status=$$?; tail -20 $(GATE_DIR)/log.txt; \
	echo "gate: exit $$status after $$((SECONDS - start)) s"; \
	[ $$status -eq 0 ] && grep -qx PASS $(GATE_DIR)/log.txt

# The reset test starts every register at X and holds reset for one edge.
# Its RTL run takes seconds and is part of make test.
xreset: xreset-rtl xreset-gate

xreset-rtl:
	@$(call run_test,xreset-rtl,true,$(call sim_run_x,dv/tb/gate/tb.f,tqm_xreset_tb,$(SEED)))

$(GATE_DIR)/xreset.f: $(GATE_DIR)/netlist.f $(XRESET_TB)
	@{ cat $<; echo $(abspath $(XRESET_TB)); } > $@

xreset-gate: $(GATE_DIR)/xreset.f
	@$(call run_test,xreset-gate,true,$(call gate_sim_run_x,$<,tqm_xreset_tb,$(SEED)))

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# MUTANTS names the rows to run, all of them when empty.
MUTANTS     ?=
MUTANT_JOBS ?= 4

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANTS)
