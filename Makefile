SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
T ?= doc_example
BITS ?= 0
SEED ?= 1
JOBS ?= $(shell nproc)
UNIT ?=
GLS_STEPS ?=
VERILATOR ?= verilator

RTL_F := rtl/rpk.f
DV_F := dv/dv.f
CHK_F := dv/checkers/units.f
VLT := rtl/rpk.vlt
RTL_SRC := $(shell cat $(RTL_F))
DV_SRC := $(shell grep -hv '^[-+]' $(DV_F) $(CHK_F)) $(wildcard dv/tests/*.svh) $(wildcard dv/checkers/*.svh)

# COVERAGE=1 adds line, branch and cover-point counters to the testbench build.
COVERAGE ?=
COVERAGE_FLAGS := --coverage-line --coverage-user
# The model's per-cycle code is compiled with -O2 rather than Verilator's
# -Os: the build takes about three times as long, and a 1,024-bit
# MODEXP_SEC test on the coverage build took a sixth less CPU time.
# Link-time optimization lets gcc inline the runtime's assertion-control
# queries, which every assertion makes in every cycle.
VFLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	--x-assign unique --x-initial unique -O2 -MAKEFLAGS OPT_FAST=-O2 \
	-MAKEFLAGS OPT_GLOBAL=-O3 -CFLAGS -flto -LDFLAGS -flto=$(JOBS) \
	$(if $(COVERAGE),$(COVERAGE_FLAGS))
TB_BIN := $(BUILD)/tb/Vrpk_tb
TB_DPI := dv/model/rpk_bn_dpi.c

.PHONY: all lint test sim cycles elab synth unit mutants coverage formal gls pnr clean

all: lint test elab

# LINT
lint:
	@bash dv/run_lint.sh $(RTL_F) $(BUILD)/lint

# TOP-LEVEL TESTBENCH
$(TB_BIN): $(RTL_SRC) $(DV_SRC) $(TB_DPI) $(RTL_F) $(DV_F) $(CHK_F) $(VLT)
	@mkdir -p $(BUILD)/tb
	$(VERILATOR) --binary $(VFLAGS) --top-module rpk_tb -Mdir $(BUILD)/tb -o Vrpk_tb \
	  --timescale 1ns/1ps -Idv/tb -Idv/tests -Idv/model $(VLT) -f $(RTL_F) -f $(CHK_F) \
	  -f $(DV_F) $(abspath $(TB_DPI)) \
	  -LDFLAGS -lcrypto > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -50 $(BUILD)/tb/build.log; exit 1; }

sim: $(TB_BIN)
	@$(TB_BIN) +T=$(T) +BITS=$(BITS) +SEED=$(SEED)

test: $(TB_BIN) unit
	@bash dv/run_tests.sh $(TB_BIN) dv/tests/test_list.txt $(BUILD)/test

cycles: $(TB_BIN)
	@bash dv/run_cycles.sh $(TB_BIN) $(BUILD)

# UNIT TESTBENCHES
unit:
	@bash dv/run_units.sh $(BUILD)

# MUTANTS
# Deliberate test bugs from dv/mutants/table.tsv, each on a copy of the tree.
mutants:
	@bash dv/mutants/run.sh

# ELABORATION CHECK
elab:
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp bash syn/elab.sh $(RTL_F) $(BUILD)/elab

# SYNTHESIS AND TIMING
synth:
	@mkdir -p $(BUILD)/synth
	@TMPDIR=/tmp bash syn/synth.sh $(RTL_F) $(BUILD)/synth

# COVERAGE
# Line, branch and cover-point coverage over the test list and the unit benches.
coverage:
	@bash dv/run_coverage.sh $(BUILD)/coverage

# FORMAL PROOFS
formal:
	@TMPDIR=/tmp bash dv/formal/run.sh $(BUILD)/formal

# GATE-LEVEL CHECKS
# Runs on the netlist of make synth. GLS_STEPS picks some of reset, netlist,
# tb and tests, in that order.
gls:
	@TMPDIR=/tmp bash syn/gls/run.sh $(BUILD) $(GLS_STEPS)

# LAYOUT
# Every laid-out unit in turn, or UNIT=<module> alone.
pnr:
	@TMPDIR=/tmp bash syn/pnr/run.sh $(BUILD)/pnr $(UNIT)

clean:
	rm -rf $(BUILD)
