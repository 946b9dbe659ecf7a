# Commands of the team's simulator and synthesis tool, included by the Makefile.

POPPY ?= poppy
GATESYN ?= gatesyn

# One run in the simulator from a random start state of the named module. The
# test runner sets FILES, TOP, SEED, DUT and PLUSARGS before it expands this.
# A failed assertion does not end the run, so the 20th error does, before a
# broken copy fills its log with repeats of one failure.
export SIM2_RUN = $(POPPY) sim $$FILES --top $$TOP --seed $$SEED --two-state=random:$$SEED --two-state-module $$DUT --stop-after-errors 20 $$PLUSARGS

# Build of the same sources without a run, for the mutant scripts. A build
# error and a failed test both end SIM2_RUN with status 1, and only a failed
# test kills a mutant.
export SIM2_BUILD = $(POPPY) sim $$FILES --top $$TOP --lint-only

# Structural lint of the whole design by the synthesis tool
ELAB_CMD = $(GATESYN) lint --top hps_top --rules chip --no-latches -f rtl/hps.f

# TOOL CHECK
# CI calls this before its first build, so a missing tool fails the run at once.
.PHONY: tools-check
tools-check:
	@for tool in $(POPPY) $(GATESYN); do \
	  command -v "$$tool" >/dev/null || { echo "required tool not found: $$tool"; exit 1; }; \
	done

# ---- SYNTHESIS, TIMING AND LAYOUT (build/syn) ----
# Unit runs keep interface ports at the top, which synthesis splits into one
# port per modport member. A run fails when the estimate misses the clock, by
# its latest paths (summary.txt) or by the tool's own verdict in the log
# (FLOW-040), which also times the whole design where a module is built once.
HPS_F ?= rtl/hps.f
SYN_DIR ?= build/syn
SYN_THREADS ?= 4
SYN_UNITS = hps_regs hps_slot hps_bch hps_dci hps_cons hps_enc hps_rm hps_chan \
            hps_llrbuf hps_rr hps_scl hps_sort hps_srch
# The decoder core is laid out by its own units, and its whole netlist only
# gives the estimate of the paths between them.
SCL_UNITS = hps_sort hps_scl_path hps_scl_llr hps_scl_pe hps_scl_chmem hps_scl_nodes \
            hps_scl_seq hps_scl_crc hps_scl_ctrl hps_scl_ps hps_scl_result

synth_run = mkdir -p $(SYN_DIR)/$(or $(2),$(1)) && rm -f $(SYN_DIR)/$(or $(2),$(1))/summary.txt && \
	$(GATESYN) tools/synth.tcl $(1) $(HPS_F) syn/hps.sdc $(SYN_DIR)/$(or $(2),$(1)) $(SYN_THREADS) $(3) \
	> $(SYN_DIR)/$(or $(2),$(1))/log.txt 2>&1; status=$$?; \
	cat $(SYN_DIR)/$(or $(2),$(1))/summary.txt 2>/dev/null || tail -5 $(SYN_DIR)/$(or $(2),$(1))/log.txt; \
	verdict=$$(grep -oE 'the clock of [0-9]+ ps is (met with|missed by) [0-9]+ ps' $(SYN_DIR)/$(or $(2),$(1))/log.txt | tail -1); \
	echo "$(1)$(if $(3), seed $(3)): $${verdict:-no timing verdict in the log}"; \
	case "$$verdict" in *" is met with "*) ;; *) status=1 ;; esac; \
	exit $$status

# The whole design is built once for each seed of SYN_SEEDS, and the try with
# the best verdict, then the best estimate, is kept. Every figure of the draw
# moves with any change of the text, so one build says little. Tries run in
# parallel under make -j.
SYN_SEEDS ?= 0 1 2 3
synth_tries = $(addprefix synth-try-,$(SYN_SEEDS))

LAYOUT_UNITS = $(sort $(filter-out hps_scl,$(SYN_UNITS)) $(SCL_UNITS))

.PHONY: synth synth-units $(addprefix synth-,$(sort $(SYN_UNITS) $(SCL_UNITS))) pnr $(synth_tries)

$(synth_tries): synth-try-%:
	-@$(call synth_run,hps_top,hps_top/seed$*,$*)

synth: $(synth_tries)
	@python3 tools/synth_pick.py $(SYN_DIR)/hps_top $(SYN_SEEDS)

synth-units: $(addprefix synth-,$(SYN_UNITS))

$(addprefix synth-,$(sort $(SYN_UNITS) $(SCL_UNITS))): synth-%:
	@$(call synth_run,$*)

# The router runs the stock flow on the netlist of one unit (PNR_TOP) from
# syn/config.mk and syn/hps.sdc. The whole design is far over 40,000 cells,
# so plain make pnr lays out every unit in turn, checks each against the
# targets, prints one table of all of them and runs the gate-level top case.
# It goes on past a unit that misses, so that one run names every miss, and
# fails at the end.
LAYPNR ?= laypnr
FLOW_HOME ?= /opt/orfs/flow
PNR_TOP ?=
PNR_CORES ?= 4
PNR_DIR = $(SYN_DIR)/pnr/$(PNR_TOP)
need_unit = @test -n "$(PNR_TOP)" || { echo "$@: name the unit with PNR_TOP=UNIT"; exit 1; }

# A unit's layout and check start from empty folders, so that no report of an
# earlier run can stand for this one.
pnr:
ifeq ($(PNR_TOP),)
	@failed=""; \
	for unit in $(LAYOUT_UNITS); do \
	  $(MAKE) --no-print-directory pnr PNR_TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-table || failed="$$failed pnr-table"; \
	$(MAKE) --no-print-directory gls-hps_top || failed="$$failed gls-hps_top"; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: every unit met its targets"
else
	@rm -rf $(PNR_DIR) $(EQ_DIR)
	@$(call synth_run,$(PNR_TOP))
	mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_TOP) \
	  HPS_FILE_LIST=$(abspath $(HPS_F)) \
	  SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(PNR_TOP)/$(PNR_TOP).v) \
	  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) WORK_HOME=.
	@$(pnr_table) --no-eq $(PNR_TOP)
	@$(MAKE) --no-print-directory pnr-eq
	@$(pnr_table) $(PNR_TOP)
endif

# The corner report of a finished layout (6_corners.rpt and 6_constraints.rpt)
# alone, for a layout made before the report hook: laypnr reads 6_final.odb,
# 6_final.sdc and 6_final.spef of PNR_TOP and runs no stage of the flow again.
.PHONY: pnr-corners
pnr-corners:
	$(need_unit)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_TOP) \
	  HPS_FILE_LIST=$(abspath $(HPS_F)) \
	  OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) WORK_HOME=. \
	  RUN_SCRIPT=$(CURDIR)/tools/corner_report.tcl RUN_LOG_NAME_STEM=6_corners run > /dev/null
	@$(pnr_table) --no-eq $(PNR_TOP)

# The routed netlist against the RTL. The checker refuses inputs in its own
# folder, so they sit one folder below it. Where the reference holds an x (a
# read past the end of an array, say), the check lets any value stand for it.
EQCHECK ?= eqcheck
EQ_DIR = $(SYN_DIR)/eq/$(PNR_TOP)
EQ_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
            OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
            '$(EQ_LIB_DIR)/asap7sc7p5t_$(group)') \
          $(foreach macro,$(EQ_MACROS),'$(EQ_LIB_DIR)/$(macro).lib')
EQ_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
comma = ,

.PHONY: pnr-eq
pnr-eq:
	$(need_unit)
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	$(GATESYN) ref --top $(PNR_TOP) -D HPS_RAM_MACROS -f $(HPS_F) -o $(EQ_DIR)/in/ref.v \
	  $(foreach macro,$(EQ_MACROS),--lib $(EQ_LIB_DIR)/$(macro).lib) \
	  --findings $(EQ_DIR)/in/ref.found > $(EQ_DIR)/ref.log 2>&1 || { tail -5 $(EQ_DIR)/ref.log; exit 1; }
	cp $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v $(EQ_DIR)/in/net.v
	cp -r $(SYN_DIR)/$(PNR_TOP)/stages $(EQ_DIR)/in/stages
	golden_x=free; grep -qE '^(x|undriven|full_case|parallel_case) ' $(EQ_DIR)/in/ref.found && golden_x=dont_care; \
	printf '%s\n' "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(PNR_TOP)'" "verilog_design2_top: '$(PNR_TOP)'" \
	  "liberty_files: [$(subst ' ','$(comma) ',$(strip $(EQ_LIBS)))]" \
	  "mode: replace" "golden_x: $$golden_x" "coarse_cells: true" "clock: ['clk']" "hints: ['in/stages']" \
	  "report_json: 'report.json'" "budget_wall_s: 1800" > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && $(EQCHECK) --config job.yaml > check.log 2>&1; status=$$?; \
	  grep -o 'Verdict: [A-Z ]*([a-z 0-9]*)' check.log || tail -5 check.log; exit $$status

# One table over the laid-out units from the finish and route metrics, the
# slack of each corner and the constraint check (syn/corner_slack.tcl) and the
# equivalence report. A missing report, an unknown line or a unit that misses
# a target fails it: negative slack, a router or antenna fault, a slew, load
# or fan-out limit, a constraint finding or a failed equivalence check.
# --no-eq leaves out the equivalence report.
pnr_table = python3 tools/pnr_table.py --pnr-dir $(SYN_DIR)/pnr --eq-dir $(SYN_DIR)/eq \
	--platform asap7 --variant base
PNR_TABLE_UNITS ?= $(LAYOUT_UNITS)
PNR_TABLE_ARGS ?=

.PHONY: pnr-table
pnr-table:
	@$(pnr_table) $(PNR_TABLE_ARGS) $(PNR_TABLE_UNITS)
# ---- END SYNTHESIS, TIMING AND LAYOUT ----

# ---- GATE-LEVEL RUNS (build/gls) ----
# Each case runs a unit test on netlists of synthesis from unknown register
# values. The decoder core case puts the netlists of hps_scl_ctrl and
# hps_scl_path into the RTL of the rest of the core.
GLS_DIR ?= build/gls
GLS_SEED ?= 1
GLS_CASES = hps_sort hps_regs hps_llrbuf hps_slot hps_srch hps_scl_units
GLS_UNITS_hps_scl_units = hps_scl_ctrl hps_scl_path
GLS_TOP_hps_sort = hps_sort_tb
GLS_TOP_hps_scl_units = hps_scl_tb
GLS_C_hps_sort = dv/scl/hps_scl_tb.c
GLS_C_hps_srch = dv/model/hps_m_gen.c dv/model/hps_m_scl.c dv/unit/srch/srch_ref.c
GLS_C_hps_scl_units = dv/scl/hps_scl_tb.c

# The top-level loopback runs the netlist of every unit under the RTL of
# hps_top, which only connects them, and stays out of make gls.
GLS_UNITS_hps_top = hps_regs hps_slot hps_dci hps_cons hps_enc hps_rm hps_chan \
                    hps_llrbuf hps_srch hps_rr hps_scl
GLS_TOP_hps_top = hps_tb
GLS_C_hps_top = $(TOP_C_SOURCES)
GLS_PLUSARGS_hps_top = +test=loopback
export GLS_DIR GLS_SEED SYN_DIR POPPY FLOW_HOME

.PHONY: gls $(addprefix gls-,$(GLS_CASES) hps_top)

$(addprefix gls-,$(GLS_CASES) hps_top): gls-%:
	@tools/gls.sh $* $(or $(GLS_TOP_$*),tb) "$(or $(GLS_UNITS_$*),$*)" "$(GLS_C_$*)" \
	  "$(GLS_PLUSARGS_$*)"

# Every case in turn, one summary line each
gls:
	@passed=0; failed=0; \
	for name in $(GLS_CASES); do \
	  result=$$($(MAKE) --no-print-directory gls-$$name 2>&1); status=$$?; \
	  grep '^gls ' <<<"$$result" || echo "gls $$name: FAIL, no result"; \
	  if [ $$status -eq 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
