# Decoder core and sorter testbenches in Verilator, run from the repository root.
ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/scl
SEED ?= 1
CASES ?= 200
SORT_CASES ?= 20000
JOBS ?= 2

VERILATOR_FLAGS := --binary --assert --timing -Wno-fatal -j $(JOBS) -O1 \
  --x-assign unique --x-initial unique -CFLAGS -O1 -LDFLAGS -lm
RUN_FLAGS = +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2
SCL_BIN := $(BUILD)/vl_scl/tb_scl
SORT_BIN := $(BUILD)/vl_sort/tb_sort
SOURCES := $(wildcard $(ROOT)/rtl/rx/hps_scl*.sv) $(ROOT)/rtl/rx/hps_sort.sv \
  $(wildcard $(ROOT)/dv/scl/*.sv) $(wildcard $(ROOT)/dv/checkers/hps_s*_chk.sv) \
  $(wildcard $(ROOT)/dv/checkers/hps_scl_*_binds.sv) \
  $(ROOT)/dv/scl/hps_scl_tb.c $(wildcard $(ROOT)/dv/model/*.[ch])

.PHONY: all test scl sort cycles clean

all: test

test: scl sort

scl: $(SCL_BIN)
	cd $(ROOT) && $(SCL_BIN) $(RUN_FLAGS) +cases=$(CASES)

sort: $(SORT_BIN)
	cd $(ROOT) && $(SORT_BIN) $(RUN_FLAGS) +cases=$(SORT_CASES)

# Every A from 12 to 140 at AL 4, 8 and 16, then UCI decodes at N = 1,024 in
# every K_r bin, then PBCH hypotheses. The testbench fails a PDCCH or PBCH
# decode of N = 512 past 1,000 cycles, and prints the UCI figures against
# the plan without failing on them. The log keeps every line.
cycles: $(SCL_BIN)
	mkdir -p $(BUILD)
	cd $(ROOT) && $(SCL_BIN) $(RUN_FLAGS) +test=cycles > $(BUILD)/cycles.log 2>&1; \
	  status=$$?; grep -E '^(worst|decode cycles|uci (decode )?cycles|pbch decode cycles|ERROR|.*Assertion)|passed' $(BUILD)/cycles.log; \
	  [ $$status -eq 0 ] && grep -Eq '^[1-9][0-9]* passed, 0 failed' $(BUILD)/cycles.log

$(SCL_BIN): $(SOURCES) $(ROOT)/dv/scl/hps_scl_tb.f
	mkdir -p $(BUILD)/vl_scl
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/vl_scl -o tb_scl \
	  --top-module hps_scl_tb -f dv/scl/hps_scl_tb.f dv/scl/hps_scl_tb.c

$(SORT_BIN): $(SOURCES) $(ROOT)/dv/scl/hps_sort_tb.f
	mkdir -p $(BUILD)/vl_sort
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/vl_sort -o tb_sort \
	  --top-module hps_sort_tb -f dv/scl/hps_sort_tb.f dv/scl/hps_scl_tb.c

clean:
	rm -rf $(BUILD)/vl_scl $(BUILD)/vl_sort
