# Decoder core and sorter testbenches in Verilator, run from the repository root.
ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/scl
SEED ?= 1
CASES ?= 200
SORT_CASES ?= 20000

VERILATOR_FLAGS := --binary --assert --timing -Wno-fatal -j 0 -O1 \
  --x-assign unique --x-initial unique -CFLAGS -O1
RUN_FLAGS = +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2
SCL_BIN := $(BUILD)/vl_scl/tb_scl
SORT_BIN := $(BUILD)/vl_sort/tb_sort
SOURCES := $(wildcard $(ROOT)/rtl/rx/hps_scl*.sv) $(ROOT)/rtl/rx/hps_sort.sv \
  $(wildcard $(ROOT)/dv/scl/*.sv) $(wildcard $(ROOT)/dv/checkers/hps_s*_chk.sv) \
  $(ROOT)/dv/scl/hps_scl_tb.c $(wildcard $(ROOT)/dv/model/*.[ch])

.PHONY: all test scl sort cycles clean

all: test

test: scl sort

scl: $(SCL_BIN)
	cd $(ROOT) && $(SCL_BIN) $(RUN_FLAGS) +cases=$(CASES)

sort: $(SORT_BIN)
	cd $(ROOT) && $(SORT_BIN) $(RUN_FLAGS) +cases=$(SORT_CASES)

# Decode cycles at N = 512 for K = 36, 81 and 164
cycles: $(SCL_BIN)
	cd $(ROOT) && $(SCL_BIN) $(RUN_FLAGS) +test=cycles | grep -E '^decode cycles|passed'

$(SCL_BIN): $(SOURCES) $(ROOT)/dv/scl/hps_scl_tb.f
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/vl_scl -o tb_scl \
	  --top-module hps_scl_tb -f dv/scl/hps_scl_tb.f dv/scl/hps_scl_tb.c

$(SORT_BIN): $(SOURCES) $(ROOT)/dv/scl/hps_sort_tb.f
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/vl_sort -o tb_sort \
	  --top-module hps_sort_tb -f dv/scl/hps_sort_tb.f dv/scl/hps_scl_tb.c

clean:
	rm -rf $(BUILD)/vl_scl $(BUILD)/vl_sort
