# =============================================================================
# pnr.mk : router command for the layout flow
# =============================================================================

# -----------------------------------------------------------------------------
# Layout flow
# -----------------------------------------------------------------------------
# $(call pnr_run,BLOCK,NETLIST,SDC,WORK_DIR,MACROS,CONFIG,CORES,LOG)
# The stock flow runs every stage on the router, which takes OpenROAD's
# commands. The synthesis netlist is copied in, so the flow's own synthesis
# does nothing. pnr_settings.tcl is given to the first stage, because the
# router keeps those settings in the design, and routed_repair.tcl follows
# the detailed route. The router's wiring check of the final layout follows.
PNR_EXE ?= $(shell command -v laypnr)

pnr_run = test -x "$(PNR_EXE)" || { echo "pnr: the router is not installed" >&2; exit 1; }; \
          mkdir -p $(4) && \
          $(MAKE) --no-print-directory -C $(4) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(abspath $(6)) WORK_HOME=$(abspath $(4)) \
            OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(7) \
            PNR_BLOCK=$(1) PNR_NETLIST=$(abspath $(2)) PNR_SDC=$(abspath $(3)) \
            PNR_MACROS="$(5)" PRE_SYNTH_TCL=$(abspath $(TOOLS_DIR)pnr_settings.tcl) \
            POST_DETAIL_ROUTE_TCL=$(abspath $(TOOLS_DIR)routed_repair.tcl) \
            finish > $(8) 2>&1 && \
          PNR_LAYOUT=$(abspath $(4))/results/asap7/$(1)/base/6_final.odb \
          PNR_WIRING_REPORT=$(abspath $(4))/reports/asap7/$(1)/base/pnr_wiring.txt \
            $(PNR_EXE) -exit $(TOOLS_DIR)wiring.tcl >> $(8) 2>&1

# $(call pnr_script,BLOCK,WORK_DIR,CONFIG,SCRIPT,LOG)
# Runs a Tcl script on the router inside the flow's settings, on one core,
# for reports on a finished layout.
pnr_script = test -x "$(PNR_EXE)" || { echo "pnr: the router is not installed" >&2; exit 1; }; \
             $(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath $(3)) WORK_HOME=$(abspath $(2)) \
               OPENROAD_EXE=$(PNR_EXE) NUM_CORES=1 PNR_BLOCK=$(1) \
               RUN_SCRIPT=$(abspath $(4)) run > $(5) 2>&1
