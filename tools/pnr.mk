# =============================================================================
# pnr.mk : router command for the layout flow
# =============================================================================

# -----------------------------------------------------------------------------
# Layout flow
# -----------------------------------------------------------------------------
# $(call pnr_run,BLOCK,NETLIST,SDC,WORK_DIR,MACROS,CONFIG,CORES,LOG)
# The stock flow runs every stage on the router, which takes OpenROAD's
# commands. The synthesis netlist is copied in, so the flow's own synthesis
# does nothing. The router's wiring check of the final layout follows.
PNR_EXE ?= $(shell command -v laypnr)

pnr_run = test -x "$(PNR_EXE)" || { echo "pnr: the router is not installed" >&2; exit 1; }; \
          mkdir -p $(4) && \
          $(MAKE) --no-print-directory -C $(4) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(abspath $(6)) WORK_HOME=$(abspath $(4)) \
            OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(7) \
            PNR_BLOCK=$(1) PNR_NETLIST=$(abspath $(2)) PNR_SDC=$(abspath $(3)) \
            PNR_MACROS="$(5)" finish > $(8) 2>&1 && \
          PNR_LAYOUT=$(abspath $(4))/results/asap7/$(1)/base/6_final.odb \
          PNR_WIRING_REPORT=$(abspath $(4))/reports/asap7/$(1)/base/pnr_wiring.txt \
            $(PNR_EXE) -exit $(TOOLS_DIR)wiring.tcl >> $(8) 2>&1
