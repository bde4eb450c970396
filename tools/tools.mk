# =============================================================================
# tools.mk : simulator and synthesis commands
# =============================================================================

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
# $(call sim_check,FILE_LIST,TOP)
# $(call sim_run,FILE_LIST,TOP,SEED,DUT_MODULE)
sim_check = poppy sim -f $(1) --top $(2) --lint-only
sim_run   = poppy sim -f $(1) --top $(2) --seed $(3) \
            --two-state=random:$(3) --two-state-module $(4)

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------
# $(call synth_lint,FILE_LIST,TOP,CLOCK_GATE_MODULE,LOG,MACRO_MODELS)
# Macro models are read as trusted files and not judged.
# Warnings fail as well as errors, so that no finding passes on the exit code
# alone.
synth_lint = gatesyn lint --top $(2) --rules chip --no-latches \
             $(if $(3),--blackbox $(3)) $(foreach model,$(5),--ours $(model)) \
             -f $(1) > $(4) 2>&1; \
             status=$$?; cat $(4); \
             [ $$status -eq 0 ] && ! grep -q -E '^(Warning|ERROR)' $(4)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The script takes its settings from SYNTH_* variables in the environment.
synth_run = gatesyn $(TOOLS_DIR)synth.tcl

# -----------------------------------------------------------------------------
# Simulator from X
# -----------------------------------------------------------------------------
# $(call sim_run_x,FILE_LIST,TOP,SEED)
# $(call gate_sim_run_x,FILE_LIST,TOP,SEED)
# Four-state runs in which every register starts at X. The netlist runs with
# the cell models' timing off, so that its registers take their inputs at the
# clock edge as the RTL does.
sim_run_x      = poppy sim -f $(1) --top $(2) --seed $(3)
gate_sim_run_x = poppy sim -f $(1) --top $(2) --seed $(3) -nospecify

# $(call sim_verilate,FLAGS,FILE_LIST,OBJ_DIR,SOURCES,LOG)
# Builds a C++ harness against a netlist with the simulator's own front end.
sim_verilate = poppy verilate $(1) -f $(2) -Mdir $(3) $(4) > $(5) 2>&1

# -----------------------------------------------------------------------------
# Equivalence check
# -----------------------------------------------------------------------------
# $(call eq_run,WORK_DIR,TOP,REFERENCE,NETLIST,HINTS,LIBS,CLOCK,BUDGET_S,THREADS,RESET,RSS_GB,UNSET)
# REFERENCE, NETLIST and HINTS are given relative to WORK_DIR and must lie one
# folder below it, because the checker refuses inputs in its own folder and
# paths through a link. Only exit 0 is a proof: 1 is a difference, and 2 (no
# answer, a time-out among them) fails as well. The reset is held for one
# edge, the whole reset of the design, and the memory budget lets the checker
# leave out its ladder instead of growing until the host stops it. UNSET, when
# given, says what a register that no reset sets may power up as.
eq_run = cd $(1) && \
         { echo "input_paths:"; \
           echo "  - ['$(strip $(3))', '$(strip $(3)).boxes']"; \
           echo "  - ['$(strip $(4))', '$(strip $(3)).boxes']"; \
           echo "verilog_design1_top: '$(strip $(2))'"; \
           echo "verilog_design2_top: '$(strip $(2))'"; \
           echo "liberty_files: $(call eq_list,$(6))"; \
           echo "mode: replace"; \
           echo "golden_x: free"; \
           echo "coarse_cells: true"; \
           echo "clock: ['$(strip $(7))']"; \
           echo "reset: {$(strip $(10)): 0}"; \
           echo "reset_cycles: 1"; \
           $(if $(strip $(12)),echo "unset_registers: $(strip $(12))";) \
           $(if $(strip $(5)),echo "hints: ['$(strip $(5))']";) \
           echo "budget_wall_s: $(8)"; \
           echo "threads: $(9)"; \
           echo "budget_rss_gb: $(strip $(11))"; \
           echo "report_json: eq_report.json"; \
           echo "log_file: eq.log"; \
         } > job.yaml && \
         eqcheck --config job.yaml

eq_comma := ,
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_list   = [$(subst $(eq_space),$(eq_comma)$(eq_space),$(strip $(1:%='%')))]
