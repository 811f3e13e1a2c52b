# Chinook-SGM build and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
export TMPDIR ?= /tmp

RTL_F := rtl/cnk_top.f
TB_F := dv/tb/tb.f
C_SRC := sw/cnk_driver.c dv/tb/cnk_dpi_hal.c dv/tb/cnk_sequences.c \
         $(wildcard dv/tb/cnk_top_sequences.c)
RTL_SRC := $(shell find rtl -name '*.sv' -o -name '*.f')
TB_SRC := $(shell find dv/tb -name '*.sv' -o -name '*.c' -o -name '*.f') \
          $(wildcard sw/*.c sw/*.h)
SIM := $(BUILD)/sim/Vcnk_tb

VERILATOR_BASE_FLAGS := --binary --timing --assert -j $(JOBS) \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -LDFLAGS "-lpthread"
VERILATOR_CFLAGS := -CFLAGS "-O1 -I$(CURDIR)/sw"
VERILATOR_SIM_FLAGS := $(VERILATOR_BASE_FLAGS) --top-module cnk_tb $(VERILATOR_CFLAGS) \
  --Mdir $(BUILD)/sim -o Vcnk_tb

.PHONY: all lint lint-verilator lint-slang elab sim test test-layout coverage \
        perf accuracy timing synth gls formal clean help

all: lint test elab

help:
	@echo "make lint   Verilator -Wall and slang on the RTL, at 1920 and at the layout width"
	@echo "make test   model self-checks, unit benches and top-level tests, and make test-layout"
	@echo "make elab   Yosys elaboration check of the whole design, at 1920 and at the layout width"
	@echo "make test-layout the mesh and rect bench built at the layout width, on the rect tests up to 512 wide"
	@echo "make formal SymbiYosys proofs of dv/formal and their table"
	@echo "make coverage line, branch and cover point coverage of the RTL over the make test list"
	@echo "make perf   1920x32 and 1920x64 strip jobs and the derived frame rate"
	@echo "make accuracy bad pixels and float SGM agreement of the model on the scene set"
	@echo "make timing ASAP7 slow-corner timing of each unit alone (make timing-<unit> for one)"
	@echo "make synth  whole-engine synthesis with the RAMs on macros, and its timing (not in CI)"
	@echo "make pnr BLOCK=rect  place and route of one block of syn/pnr/blocks.mk at the layout width (not in CI)"
	@echo "make gls   the make synth netlist from X in Icarus and three jobs on it (not in CI, SYNTH_DIR=<synth folder>)"

# Lint and the elaboration check run at the full width and again at the
# layout width. Keep LAYOUT_MAX_WIDTH equal to PNR_MAX_WIDTH in syn/pnr/config.mk.
LAYOUT_MAX_WIDTH := 512
LAYOUT_DEFINE := CNK_LAYOUT_MAX_WIDTH=$(LAYOUT_MAX_WIDTH)
# Reduced lane window of the dsi_window layout block, also set in syn/pnr/blocks.mk
WINDOW_DEFINE := CNK_LAYOUT_WINDOW_LEVELS=64

# Lint
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module cnk_top -f $(RTL_F)
	$(VERILATOR) --lint-only -Wall --top-module cnk_top +define+$(LAYOUT_DEFINE) -f $(RTL_F)
	@echo "lint-verilator: clean at the full width and at $(LAYOUT_MAX_WIDTH)"

lint-slang:
	$(SLANG) --top cnk_top -Wextra -Werror -f $(RTL_F)
	$(SLANG) --top cnk_top -Wextra -Werror -D $(LAYOUT_DEFINE) -f $(RTL_F)
	$(SLANG) --top cnk_dsi_window -Wextra -Werror -D $(LAYOUT_DEFINE) -D $(WINDOW_DEFINE) \
	  -f rtl/common/common.f -f rtl/dsi/dsi.f
	@echo "lint-slang: clean at the full width and at $(LAYOUT_MAX_WIDTH), and the reduced dsi window"

# Elaboration check
elab:
	mkdir -p $(BUILD)/elab/full $(BUILD)/elab/layout
	ELAB_OUT=$(BUILD)/elab/full $(YOSYS) -q -l $(BUILD)/elab/full/yosys.log -c syn/elab.tcl
	ELAB_OUT=$(BUILD)/elab/layout ELAB_DEFINE=$(LAYOUT_DEFINE) \
	  $(YOSYS) -q -l $(BUILD)/elab/layout/yosys.log -c syn/elab.tcl
	@echo "elab: clean at the full width and at $(LAYOUT_MAX_WIDTH)"

# Simulation build, one binary for every bench
sim: $(SIM)

$(SIM): $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/sim
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f $(RTL_F) -f $(TB_F) $(C_SRC) \
	  > $(BUILD)/sim/build.log 2>&1 || { tail -50 $(BUILD)/sim/build.log; exit 1; }

# The mesh and rect bench alone at the layout width. make test runs it first,
# because the engine's own build is at the full width only.
LAYOUT_SIM := $(BUILD)/sim_layout/Vtb_rect

$(LAYOUT_SIM): $(RTL_SRC) $(TB_SRC)
	mkdir -p $(BUILD)/sim_layout
	$(VERILATOR) $(VERILATOR_BASE_FLAGS) --top-module tb_rect $(VERILATOR_CFLAGS) \
	  +define+$(LAYOUT_DEFINE) --Mdir $(BUILD)/sim_layout -o Vtb_rect \
	  -f $(RTL_F) -f $(TB_F) $(C_SRC) \
	  > $(BUILD)/sim_layout/build.log 2>&1 || { tail -50 $(BUILD)/sim_layout/build.log; exit 1; }

test-layout: $(LAYOUT_SIM)
	$(PYTHON) dv/run_tests.py --sim $(LAYOUT_SIM) --out $(BUILD)/tests_layout --jobs $(JOBS) \
	  --list dv/tests/layout.list

# Coverage build and run of the make test list, merged and checked. The
# start-up code is compiled without optimisation, because it runs once. The
# -O1 goes in OPT_FAST and OPT_GLOBAL, not -CFLAGS, because -CFLAGS lands
# after OPT_SLOW on the compile line and would win. At -O1 gcc spends over ten
# minutes on the coverage registration functions alone.
COV_BUILD := $(BUILD)/cov
COV_SIM := $(COV_BUILD)/Vcnk_tb
COV_TESTS := $(COV_BUILD)/tests
COV_STAMP := $(COV_TESTS)/stamp.json
COV_SRC := dv/coverage/coverage.vlt dv/coverage/cnk_cover.sv
VERILATOR_COVERAGE ?= verilator_coverage

$(COV_SIM): $(RTL_SRC) $(TB_SRC) $(COV_SRC)
	mkdir -p $(COV_BUILD)
	$(VERILATOR) $(VERILATOR_BASE_FLAGS) --top-module cnk_tb --coverage-line --coverage-user \
	  -CFLAGS "-I$(CURDIR)/sw" -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1" \
	  --Mdir $(COV_BUILD) -o Vcnk_tb -f $(RTL_F) -f $(TB_F) $(COV_SRC) $(C_SRC) \
	  > $(COV_BUILD)/build.log 2>&1 || { tail -50 $(COV_BUILD)/build.log; exit 1; }

COV_REPORT = $(PYTHON) dv/coverage/report.py --tests $(COV_TESTS) --merged $(COV_BUILD)/merged.dat \
  --annotate $(COV_BUILD)/annotate --verilator-coverage $(VERILATOR_COVERAGE) \
  --stamp $(COV_STAMP) --sim $(COV_SIM) | tee $(COV_BUILD)/report.txt

# With TEST_COVERAGE=1 (set by .ci/run) make test runs the list once on the
# coverage binary, and make coverage reports on that run's data. The stamp the
# run leaves ties the data to the binary and the lists, so the report fails on
# data of another build or of part of the list.
TEST_COVERAGE ?= 0

ifeq ($(TEST_COVERAGE),1)

test: test-layout $(COV_SIM)
	$(PYTHON) dv/run_tests.py --sim $(COV_SIM) --out $(COV_TESTS) --jobs $(JOBS) --pytest dv/model \
	  --coverage --stamp $(COV_STAMP)

coverage: test
	start=$$(date +%s); report=0; \
	$(COV_REPORT) || report=$$?; \
	echo "coverage: report took $$(( $$(date +%s) - start )) s"; \
	[ $$report -eq 0 ]

else

test: test-layout $(SIM)
	$(PYTHON) dv/run_tests.py --sim $(SIM) --out $(BUILD)/tests --jobs $(JOBS) --pytest dv/model

coverage: $(COV_SIM)
	start=$$(date +%s); tests=0; report=0; \
	$(PYTHON) dv/run_tests.py --sim $(COV_SIM) --out $(COV_TESTS) --jobs $(JOBS) --coverage \
	  --stamp $(COV_STAMP) | tee $(COV_BUILD)/tests.log || tests=$$?; \
	$(COV_REPORT) || report=$$?; \
	echo "coverage: tests and report took $$(( $$(date +%s) - start )) s"; \
	[ $$tests -eq 0 ] && [ $$report -eq 0 ]

endif

perf: $(SIM)
	$(PYTHON) dv/run_tests.py --sim $(SIM) --out $(BUILD)/perf --jobs 2 --list dv/tests/perf.tests
	$(PYTHON) dv/tests/perf.py --out $(BUILD)/perf

# Accuracy of the bit-exact model on the synthetic scenes, two processes
ACCURACY_JOBS ?= 2

accuracy:
	$(PYTHON) dv/tests/accuracy.py --jobs $(ACCURACY_JOBS)

# Mutants, each built on a copy of the tree with only its bench as the top
.PHONY: mutants
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))

mutants:
	mkdir -p $(BUILD)/mutants
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --build-jobs 2 \
	  --results $(BUILD)/mutants/results.tsv

# Formal proofs, FORMAL_JOBS solver runs at once
FORMAL_JOBS ?= 3

formal:
	mkdir -p $(BUILD)/formal
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) \
	  | tee $(BUILD)/formal/report.txt

# Unit timing on ASAP7 at the slow corner
TIMING_UNITS := sgm dsi cost sel post rect mesh rdma wdma csr safe rev

timing: $(addprefix timing-,$(TIMING_UNITS))

timing-%:
	bash syn/unit_timing.sh $* $(BUILD)/timing

# Whole-engine synthesis on ASAP7 macros and slow-corner timing, outside CI.
# SYNTH_JOBS units are synthesized at once, each in its own Yosys.
SYNTH_JOBS ?= 3

synth:
	mkdir -p $(BUILD)/synth
	/usr/bin/time -v -o $(BUILD)/synth/time.txt bash syn/synth.sh $(BUILD) $(SYNTH_JOBS) \
	  | tee $(BUILD)/synth/report.txt
	grep -E "Elapsed|Maximum resident" $(BUILD)/synth/time.txt | tee -a $(BUILD)/synth/report.txt

# Gate-level simulation of the make synth netlists, outside CI. Each step runs
# under a virtual memory cap, GLS_MEM_KB for the build of the whole netlist,
# GLS_RUN_MEM_KB for each run on it and for cnk_dsi alone, and
# GLS_SMALL_MEM_KB for the RTL and the other units.
SYNTH_DIR ?= $(BUILD)/synth
GLS_MEM_KB ?= 19000000
GLS_RUN_MEM_KB ?= 9500000
GLS_SMALL_MEM_KB ?= 3500000

gls:
	mkdir -p $(BUILD)/gls
	GLS_MEM_KB=$(GLS_MEM_KB) GLS_RUN_MEM_KB=$(GLS_RUN_MEM_KB) GLS_SMALL_MEM_KB=$(GLS_SMALL_MEM_KB) GLS_JOBS=2 PYTHON=$(PYTHON) \
	  bash dv/gls/run.sh $(SYNTH_DIR) $(BUILD)/gls | tee $(BUILD)/gls/report.txt

clean:
	rm -rf $(BUILD)

# Place and route of one block on the ORFS flow, outside CI. The run folder
# build/pnr/<block> holds every ORFS result, log and report.
BLOCK ?= rect
PNR_CORES ?= 4
PNR_DIR := $(abspath $(BUILD))/pnr/$(BLOCK)
PNR_FLOW = env MAKEFLAGS= MAKELEVEL= $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_ROOT=$(CURDIR) PNR_BLOCK=$(BLOCK) \
  WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-floorplan pnr-check

pnr:
	test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	/usr/bin/time -v -o $(PNR_DIR)/time.txt $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow.log; exit 1; }
	$(MAKE) pnr-check BLOCK=$(BLOCK)

# Pass or fail of a finished run, with its figures
pnr-check:
	$(PYTHON) syn/pnr/check.py $(PNR_DIR) $(BLOCK) | tee $(PNR_DIR)/summary.txt

# Synthesis and floorplan only, to catch a configuration error early
pnr-floorplan:
	mkdir -p $(PNR_DIR)
	$(PNR_FLOW) floorplan > $(PNR_DIR)/floorplan.log 2>&1 || { tail -30 $(PNR_DIR)/floorplan.log; exit 1; }
	tail -5 $(PNR_DIR)/floorplan.log
