# Lint, test and structural checks of the PDCCH polar subsystem.
SHELL := /bin/bash
BUILD ?= build
TEST ?=
SEED ?= 1
VENV := $(BUILD)/venv
TOP_C_SOURCES := dv/model/hps_m_gen.c dv/model/hps_m_chan.c dv/model/hps_m_scl.c \
  dv/model/hps_m_top.c dv/model/hps_m_cmd.c
PY := $(VENV)/bin/python
export BUILD PY

include tools/tools.mk

.PHONY: all lint test elab venv clean study study-quick cycles mutants mutants-draw reconfig-long

all: lint test elab

# PYTHON ENVIRONMENT
venv: $(VENV)/.installed

$(VENV)/.installed: dv/py/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet -r dv/py/requirements.txt
	touch $@

# LINT
lint:
	verilator --lint-only -Wall rtl/hps_waivers.vlt -f rtl/hps.f --top-module hps_top
	slang --quiet -f rtl/hps.f --top hps_top

# TESTS
# Without TEST the CI set runs, or its lines named UNIT; with TEST one
# top-level test runs with SEED
test: venv
ifeq ($(TEST),)
	dv/run_tests.sh dv/tests/ci.txt $(UNIT)
else
	mkdir -p $(BUILD)
	printf 'top %s %s hps_tb hps_top dv/tests/top.f %s\n' $(TEST) $(SEED) "$(TOP_C_SOURCES)" > $(BUILD)/one_test.txt
	dv/run_tests.sh $(BUILD)/one_test.txt
endif

# 200 slots of 75,000 cycles with a commit every slot, outside the CI set
reconfig-long:
	$(MAKE) test TEST=reconfig_long SEED=1

# DECODER STUDY
STUDY_SOURCES := dv/model/hps_study.c dv/model/hps_m_gen.c dv/model/hps_m_scl.c dv/model/hps_m_fscl.c

$(BUILD)/study/hps_study: $(STUDY_SOURCES) $(wildcard dv/model/*.h)
	mkdir -p $(BUILD)/study
	cc -O2 -Idv/model -o $@ $(STUDY_SOURCES) -lm -pthread

study: $(BUILD)/study/hps_study
	$(BUILD)/study/hps_study | tee $(BUILD)/study/study.log

study-quick: $(BUILD)/study/hps_study
	STUDY_QUICK=1 $(BUILD)/study/hps_study

# DECODE CYCLES at N = 512 for K = 36, 81 and 164
cycles:
	$(MAKE) -C dv/scl cycles BUILD=$(abspath $(BUILD))/scl

# MUTANTS
# Every row of the mutant table of deliberate test bugs, or the row named by ID
ID ?=
mutants:
	dv/mutants/run.sh $(ID)

# A new draw goes to the build folder; its rows are added to the table by hand
mutants-draw:
	rm -f $(BUILD)/mutants/draw.tsv
	dv/mutants/draw.sh $(BUILD)/mutants/draw.tsv

# FORMAL
# Both proof files share the make job slots; each task leaves its work folder
# in $(BUILD)/formal
FORMAL_SETS := hps_slot hps_srch

.PHONY: formal $(addprefix formal-,$(FORMAL_SETS))

formal:
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -j$$(nproc) $(addprefix formal-,$(FORMAL_SETS))

$(addprefix formal-,$(FORMAL_SETS)): formal-%:
	mkdir -p $(BUILD)/formal
	cd dv/formal && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby \
	  > $(abspath $(BUILD))/formal/$*.log 2>&1; status=$$?; \
	  grep -h 'DONE' $(abspath $(BUILD))/formal/$*.log; exit $$status

# STRUCTURAL CHECK
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)
