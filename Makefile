# Lint, test and structural checks of the PDCCH polar subsystem.
SHELL := /bin/bash
BUILD ?= build
TEST ?=
SEED ?= 1
# both, verilator or event: the simulators that run unit and top tests
SIMS ?= both
PLUSARGS ?=
# seconds allowed for one simulator run
TIMEOUT ?= 1800
# 1 or 0: Verilator binaries with or without coverage counters
COVERAGE ?= 1
VENV := $(BUILD)/venv
TOP_C_SOURCES := dv/model/hps_m_gen.c dv/model/hps_m_chan.c dv/model/hps_m_scl.c \
  dv/model/hps_m_top.c dv/model/hps_m_cmd.c
PY := $(VENV)/bin/python
export BUILD PY SIMS TIMEOUT COVERAGE

include tools/tools.mk

.DEFAULT_GOAL := all

.PHONY: all lint test coverage elab venv clean study study-quick cycles mutants mutant-proofs mutants-draw reconfig-long pbch-noise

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
# Without TEST the CI set runs, JOBS lines at a time, or its lines named UNIT;
# with TEST one top-level test runs with SEED and PLUSARGS
test: venv
ifeq ($(TEST),)
	dv/run_tests.sh dv/tests/ci.txt $(UNIT)
else
	mkdir -p $(BUILD)
	printf 'top %s %s hps_tb hps_top dv/tests/top.f %s %s\n' $(TEST) $(SEED) "$(TOP_C_SOURCES)" "$(PLUSARGS)" > $(BUILD)/one_test.txt
	dv/run_tests.sh $(BUILD)/one_test.txt
endif

# COVERAGE
# Line and branch coverage of the RTL and the cover points of the plan, from
# the counters that the Verilator runs of the last make test wrote. The check
# prints every hole and fails below 90 percent, on an unreached point, on a run
# without counters and on a missing or unreadable input.
COVERAGE_DIR := $(BUILD)/coverage

coverage:
	rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	runs=$$(ls $(BUILD)/ci/coverage/ci/*.dat 2>/dev/null) || { echo "coverage: no counters in $(BUILD)/ci/coverage/ci, run make test first"; exit 1; }; \
	  verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$runs > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; exit 1; }
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log 2>&1 || { cat $(COVERAGE_DIR)/annotate.log; exit 1; }
	python3 dv/coverage/check.py --merged $(COVERAGE_DIR)/merged.dat --runs $(BUILD)/ci/coverage/ci \
	  --logs $(BUILD)/ci/logs

# 200 slots of 75,000 cycles at full load with a commit every slot, outside the
# CI set; SIMS=verilator or SIMS=event runs it in one simulator. The long runs
# build Verilator without coverage counters, which halve its speed.
reconfig-long:
	$(MAKE) test TEST=reconfig_long SEED=1 TIMEOUT=14400 COVERAGE=0

# DECODER STUDY
STUDY_SOURCES := dv/model/hps_study.c dv/model/hps_m_gen.c dv/model/hps_m_chan.c dv/model/hps_m_scl.c \
  dv/model/hps_m_fscl.c

$(BUILD)/study/hps_study: $(STUDY_SOURCES) $(wildcard dv/model/*.h)
	mkdir -p $(BUILD)/study
	cc -O2 -Idv/model -o $@ $(STUDY_SOURCES) -lm -pthread

study: $(BUILD)/study/hps_study
	$(BUILD)/study/hps_study | tee $(BUILD)/study/study.log
	STUDY_UCI=1 $(BUILD)/study/hps_study | tee $(BUILD)/study/study_uci.log
	STUDY_UCI_SCALE=1 $(BUILD)/study/hps_study | tee $(BUILD)/study/study_uci_scale.log
	STUDY_PBCH=1 $(BUILD)/study/hps_study | tee $(BUILD)/study/study_pbch.log

study-quick: $(BUILD)/study/hps_study
	STUDY_QUICK=1 $(BUILD)/study/hps_study

# DECODE CYCLES at N = 512 for every A at AL 4, 8 and 16, failing past 1,000
cycles:
	$(MAKE) -C dv/scl cycles BUILD=$(abspath $(BUILD))/scl

# MUTANTS
# Every row of the mutant table of deliberate test bugs, or the row named by
# ID, and the equivalence proofs of the rows listed as equivalent (of the row
# ID only, if it has one), which start once those rows have run. The run
# fails if a row or a proof fails.
ID ?=
mutants:
	dv/mutants/run.sh --proofs $(ID)

# The equivalence proofs alone: every row listed as equivalent, or the row ID
mutant-proofs:
	dv/mutants/prove.sh $(ID)

# A new draw goes to the build folder; its rows are added to the table by hand.
# DRAW_ARGS="-f 2 -x rst_n" DRAW_FILES="..." tops up each file to two rows.
DRAW_ARGS ?=
DRAW_FILES ?=
mutants-draw:
	rm -f $(BUILD)/mutants/draw.tsv
	dv/mutants/draw.sh $(DRAW_ARGS) $(BUILD)/mutants/draw.tsv $(DRAW_FILES)

# FORMAL
# Both proof files share the make job slots; each task leaves its work folder
# in $(BUILD)/formal
FORMAL_SETS := hps_slot hps_srch

.PHONY: formal $(addprefix formal-,$(FORMAL_SETS))

FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIMEOUT ?= 1800

# The summary counts the tasks of both proof files by their closing line.
# Under a jobserver (the CI list) the tasks take their slots from it instead.
FORMAL_J = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(FORMAL_JOBS))

formal:
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) $(FORMAL_J) $(addprefix formal-,$(FORMAL_SETS)); \
	  status=$$?; logs="$(addprefix $(BUILD)/formal/,$(addsuffix .log,$(FORMAL_SETS)))"; \
	  passed=$$(cat $$logs | grep -c 'DONE (PASS'); \
	  failed=$$(cat $$logs | grep 'DONE (' | grep -vc 'DONE (PASS'); \
	  echo "$$passed passed, $$failed failed"; exit $$status

# A proof file has a time limit because the prover keeps the slot of a process
# it stops, so a failing task could otherwise leave the pool empty for good.
$(addprefix formal-,$(FORMAL_SETS)): formal-%:
	mkdir -p $(BUILD)/formal
	cd dv/formal && TMPDIR=/tmp timeout -k 60 $(FORMAL_TIMEOUT) sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby \
	  > $(abspath $(BUILD))/formal/$*.log 2>&1; status=$$?; \
	  grep -h 'DONE' $(abspath $(BUILD))/formal/$*.log; \
	  [ $$status -ne 124 ] || echo "formal-$*: FAILED, time limit of $(FORMAL_TIMEOUT) s reached"; exit $$status

# STRUCTURAL CHECK
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)

# METRIC STOP AND FRAME ERROR RUNS
# Long top-level runs in Verilator, outside the CI set. et searches noise-only
# candidates together with signal candidates and prints the mean decode cycles
# of the noise-only ones over the longest decode of the same code. fer runs
# 2,000 loopback frames, UCI jobs or PBCH jobs per pair and holds each to a
# FER of at most 1.5e-2. pbch-noise counts the false passes of 2,000
# noise-only PBCH decode jobs and prints their mean decode cycles per
# hypothesis; the requirements set no figure for either.
ET_TESTS := et_reset et_above
FER_TESTS := fer_a57_al4 fer_a39_al16
FER_UCI_TESTS := fer_uci_a19_e320 fer_uci_a1013_e1728
FER_PBCH_TESTS := fer_pbch
PBCH_NOISE_TEST := noise_pbch
FER_LIMIT := 0.015
LONG_TIMEOUT := 21600
TOP_LOG = $(BUILD)/ci/logs/top_$(1)_s$(SEED).log

# Noise-only candidates are those the llr commands filled with noise; every
# core result is matched to its command by core and entry
define ET_CYCLES
/: llr slot=.* noise/ {
  al = $$0; sub(/.* al=/, "", al); sub(/ .*/, "", al)
  cce = $$0; sub(/.* cce=/, "", cce); sub(/ .*/, "", cce)
  noise[al " " cce] = 1
}
/^core [01] cycle [0-9]+: entry / { command[$$2 " " $$6] = $$8 " " $$10 " " $$12 }
/^core [01] cycle [0-9]+: result of entry / {
  split(command[$$2 " " $$8], field, " ")
  code = "A " field[3] " AL " field[1]
  if ((field[1] " " field[2]) in noise) { noise_sum[code] += $$10; noise_count[code]++ }
  else { signal_count[code]++; if ($$10 > full[code]) full[code] = $$10 }
}
END {
  if (length(noise_count) == 0) { print "no noise-only decode found"; exit 1 }
  for (code in noise_count)
    printf "%s: %d noise-only decodes, mean %.1f cycles, full decode %d cycles (%d signal decodes), ratio %.3f\n",
      code, noise_count[code], noise_sum[code] / noise_count[code], full[code], signal_count[code],
      full[code] ? noise_sum[code] / noise_count[code] / full[code] : 0
}
endef
export ET_CYCLES

# A UCI job is right when its decode report is OK, every block passed and the
# payload equals the one of the ugen command with the same slot and start
# word, as the command trace of the log gives it
define UCI_FER
function value(key) {
  if (!match($$0, " " key "=[^ ]*")) return ""
  return substr($$0, RSTART + length(key) + 2, RLENGTH - length(key) - 2)
}
function payload(hex, a,    digits, top) {
  hex = tolower(hex)
  sub(/^0x/, "", hex)
  digits = int((a + 3) / 4)
  while (length(hex) < digits) hex = "0" hex
  hex = substr(hex, length(hex) - digits + 1)
  if (a % 4) {
    top = (index("0123456789abcdef", substr(hex, 1, 1)) - 1) % (2 ^ (a % 4))
    hex = substr("0123456789abcdef", top + 1, 1) substr(hex, 2)
  }
  return hex
}
/^cycle [0-9]+ line [0-9]+: ugen / { sent[value("slot") " " value("llr")] = payload(value("uci"), value("a")) }
/^cycle [0-9]+ line [0-9]+: udec / { jobs++ }
/^report .* kind=uci .* blocks=/ {
  key = value("slot") " " value("llr")
  if (!(key in sent) || (key in seen)) { print "  unexpected decode report: " $$0; stray++; next }
  seen[key] = 1
  reports++
  passed = value("pass0") == 1 && (value("blocks") == 1 || value("pass1") == 1)
  errors += !(value("status") == "OK" && passed && payload(value("payload"), value("a")) == sent[key])
}
END {
  printf "  %d UCI decode jobs, %d decode reports, %d job errors\n", jobs, reports, errors
  if (jobs == 0 || reports != jobs || stray) { print "  not every job gave exactly one decode report"; exit 1 }
  printf "  FER %.4f, target at most %s: %s\n", errors / jobs, limit, errors / jobs <= limit ? "met" : "missed"
  exit errors / jobs > limit
}
endef
export UCI_FER

# A PBCH job is right when its decode report is OK, passed, and gives the nu
# and the 32 payload bits of the bgen command with the same slot and start
# word: the MIB, SFN4, the half-frame bit, then the SSB index's 6th to 4th
# bits for L_max 64 or the k_SSB bit and two zeros
define PBCH_FER
function value(key) {
  if (!match($$0, " " key "=[^ ]*")) return ""
  return substr($$0, RSTART + length(key) + 2, RLENGTH - length(key) - 2)
}
function hex(text, digits) {
  text = tolower(text)
  sub(/^0x/, "", text)
  while (length(text) < digits) text = "0" text
  return substr(text, length(text) - digits + 1)
}
/^cycle [0-9]+ line [0-9]+: bgen / {
  ssb = value("ssb") + 0
  last = value("lmax") == 64 ? int(ssb / 8) % 8 : 4 * (value("kssb") + 0)
  key = value("slot") " " value("llr")
  sent[key] = hex(value("mib"), 6) sprintf("%02x", 16 * value("sfn4") + 8 * value("hrf") + last)
  nu[key] = value("lmax") == 4 ? ssb % 4 : ssb % 8
}
/^cycle [0-9]+ line [0-9]+: bdec / { jobs++ }
/^report .* kind=pbch .* mask=/ {
  key = value("slot") " " value("llr")
  if (!(key in sent) || (key in seen)) { print "  unexpected decode report: " $$0; stray++; next }
  seen[key] = 1
  reports++
  right = value("status") == "OK" && value("pass") == 1 && value("nu") == nu[key] && hex(value("payload"), 8) == sent[key]
  errors += !right
  passed += value("passed") > 1
}
END {
  printf "  %d PBCH decode jobs, %d decode reports, %d job errors, %d jobs with more than one hypothesis passing\n", jobs, reports, errors, passed
  if (jobs == 0 || reports != jobs || stray) { print "  not every job gave exactly one decode report"; exit 1 }
  printf "  FER %.4f, target at most %s: %s\n", errors / jobs, limit, errors / jobs <= limit ? "met" : "missed"
  exit errors / jobs > limit
}
endef
export PBCH_FER

# Every decode of the noise-only run is a PBCH hypothesis, so the core trace
# gives the cycles per hypothesis; a job that passes is a false pass
define PBCH_NOISE
function value(key) {
  if (!match($$0, " " key "=[^ ]*")) return ""
  return substr($$0, RSTART + length(key) + 2, RLENGTH - length(key) - 2)
}
/^cycle [0-9]+ line [0-9]+: bdec / { jobs++ }
/^core [01] cycle [0-9]+: result of entry / { decodes++; cycles += $$10; if ($$10 > longest) longest = $$10 }
/^report .* kind=pbch .* mask=/ {
  reports++
  if (value("status") != "OK") bad++
  else if (value("pass") == 1) { false_passes++; print "  false pass: " $$0 }
}
END {
  if (jobs == 0 || reports != jobs || bad || decodes == 0) {
    printf "  %d jobs, %d decode reports, %d not OK, %d decodes traced\n", jobs, reports, bad, decodes
    exit 1
  }
  printf "  %d noise-only PBCH decode jobs, %d false passes (%.2e)\n", jobs, false_passes, false_passes / jobs
  printf "  %d hypotheses decoded, mean %.1f cycles, longest %d (%.1f hypotheses per job)\n", decodes, cycles / decodes, longest, decodes / jobs
}
endef
export PBCH_NOISE

.PHONY: et fer

et:
	status=0; \
	for test in $(ET_TESTS); do \
	  $(MAKE) test TEST=$$test SIMS=verilator TIMEOUT=$(LONG_TIMEOUT) COVERAGE=0 \
	    PLUSARGS="+trace_core +trace_cmd" || status=1; \
	  echo "$$test:"; \
	  awk "$$ET_CYCLES" $(call TOP_LOG,$${test}) || status=1; \
	  grep -h 'noise-only decodes:' $(call TOP_LOG,$${test}) || status=1; \
	done; \
	exit $$status

fer:
	status=0; \
	for test in $(FER_TESTS); do \
	  $(MAKE) test TEST=$$test SIMS=verilator TIMEOUT=$(LONG_TIMEOUT) COVERAGE=0 || status=1; \
	  line=$$(grep -h 'note: frames:' $(call TOP_LOG,$${test})) || { echo "$$test: no frame count"; status=1; continue; }; \
	  echo "$$test: $${line#note: }"; \
	  echo "$$line" | awk -v limit=$(FER_LIMIT) '{ fer = $$8 / $$3; \
	    printf "  FER %.4f, target at most %s: %s\n", fer, limit, fer <= limit ? "met" : "missed"; \
	    exit fer > limit }' || status=1; \
	done; \
	for test in $(FER_UCI_TESTS); do \
	  $(MAKE) test TEST=$$test SIMS=verilator TIMEOUT=$(LONG_TIMEOUT) COVERAGE=0 PLUSARGS=+trace_cmd || status=1; \
	  echo "$$test:"; \
	  awk -v limit=$(FER_LIMIT) "$$UCI_FER" $(call TOP_LOG,$${test}) || status=1; \
	done; \
	for test in $(FER_PBCH_TESTS); do \
	  $(MAKE) test TEST=$$test SIMS=verilator TIMEOUT=$(LONG_TIMEOUT) COVERAGE=0 PLUSARGS=+trace_cmd || status=1; \
	  echo "$$test:"; \
	  awk -v limit=$(FER_LIMIT) "$$PBCH_FER" $(call TOP_LOG,$${test}) || status=1; \
	done; \
	exit $$status

pbch-noise:
	status=0; \
	$(MAKE) test TEST=$(PBCH_NOISE_TEST) SIMS=verilator TIMEOUT=$(LONG_TIMEOUT) COVERAGE=0 \
	  PLUSARGS="+trace_cmd +trace_core" || status=1; \
	echo "$(PBCH_NOISE_TEST):"; \
	awk "$$PBCH_NOISE" $(call TOP_LOG,$(PBCH_NOISE_TEST)) || status=1; \
	exit $$status
