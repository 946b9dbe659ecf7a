# Commands of the team's simulator and synthesis tool, included by the Makefile.

POPPY ?= poppy
GATESYN ?= gatesyn

# One run in the simulator from a random start state of the named module. The
# test runner sets FILES, TOP, SEED, DUT and PLUSARGS before it expands this.
export SIM2_RUN = $(POPPY) sim $$FILES --top $$TOP --seed $$SEED --two-state=random:$$SEED --two-state-module $$DUT $$PLUSARGS

# Structural lint of the whole design by the synthesis tool
ELAB_CMD = $(GATESYN) lint --top hps_top --rules chip --no-latches -f rtl/hps.f

# ---- SYNTHESIS, TIMING AND LAYOUT (build/syn) ----
# Unit runs keep interface ports at the top, which synthesis splits into one
# port per modport member. A run fails when the estimate misses the clock.
HPS_F ?= rtl/hps.f
SYN_DIR ?= build/syn
SYN_THREADS ?= 4
SYN_UNITS = hps_regs hps_slot hps_dci hps_cons hps_enc hps_rm hps_chan \
            hps_llrbuf hps_rr hps_scl hps_sort hps_srch

synth_run = mkdir -p $(SYN_DIR)/$(1) && rm -f $(SYN_DIR)/$(1)/summary.txt && \
	$(GATESYN) tools/synth.tcl $(1) $(HPS_F) syn/hps.sdc $(SYN_DIR)/$(1) $(SYN_THREADS) \
	> $(SYN_DIR)/$(1)/log.txt 2>&1; status=$$?; \
	cat $(SYN_DIR)/$(1)/summary.txt 2>/dev/null || tail -5 $(SYN_DIR)/$(1)/log.txt; \
	exit $$status

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS)) pnr

synth:
	@$(call synth_run,hps_top)

synth-units: $(addprefix synth-,$(SYN_UNITS))

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@$(call synth_run,$*)

# The router runs the stock flow on the netlist of one unit or of the whole
# design (PNR_TOP) from syn/config.mk and syn/hps.sdc.
LAYPNR ?= laypnr
FLOW_HOME ?= /opt/orfs/flow
PNR_TOP ?= hps_top
PNR_CORES ?= 4
PNR_DIR = $(SYN_DIR)/pnr/$(PNR_TOP)
PNR_HOOK = $(CURDIR)/tools/pnr_align_ports.tcl
PNR_HOOKS = $(foreach step,FLOORPLAN GLOBAL_PLACE RESIZE CTS GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT,PRE_$(step)_TCL=$(PNR_HOOK))

pnr:
	@$(call synth_run,$(PNR_TOP))
	mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_TOP) \
	  HPS_FILE_LIST=$(abspath $(HPS_F)) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(PNR_TOP)/$(PNR_TOP).v) \
	  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) WORK_HOME=. \
	  $(PNR_HOOKS)
# ---- END SYNTHESIS, TIMING AND LAYOUT ----
