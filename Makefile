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
ECC_F := rtl/rpk_ecc.f
DV_F := dv/dv.f
CHK_F := dv/checkers/units.f
VLT := rtl/rpk.vlt
RTL_SRC := $(shell cat $(RTL_F))
DV_SRC := $(shell grep -hv '^[-+]' $(DV_F) $(CHK_F)) $(wildcard dv/tests/*.svh) $(wildcard dv/checkers/*.svh) $(wildcard dv/tb/*.svh)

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

# Lint and elaboration take each file list with its top module.
DESIGNS := $(RTL_F):rpk_top $(ECC_F):rpk_ecc_top

.PHONY: all lint test sim cycles elab synth unit mutants coverage formal equiv gls pnr clean

all: lint test elab

# ELLIPTIC-CURVE ENGINE BENCH
# dv/ecc/ecc.mk adds the targets ecc-test, ecc-sim and ecc-cycles and the list
# ECC_TESTS of its test names. make test and make cycles run both benches, and
# make sim runs a test named in ECC_TESTS on the ECC bench.
include dv/ecc/ecc.mk
ECC_SIM := $(filter $(T),$(ECC_TESTS))

# LINT
lint:
	@bash dv/run_lint.sh $(BUILD)/lint $(DESIGNS)

# TOP-LEVEL TESTBENCH
$(TB_BIN): $(RTL_SRC) $(DV_SRC) $(TB_DPI) $(RTL_F) $(DV_F) $(CHK_F) $(VLT)
	@mkdir -p $(BUILD)/tb
	$(VERILATOR) --binary $(VFLAGS) --top-module rpk_tb -Mdir $(BUILD)/tb -o Vrpk_tb \
	  --timescale 1ns/1ps -Idv/tb -Idv/tests -Idv/model $(VLT) -f $(RTL_F) -f $(CHK_F) \
	  -f $(DV_F) $(abspath $(TB_DPI)) \
	  -LDFLAGS -lcrypto > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -50 $(BUILD)/tb/build.log; exit 1; }

ifneq ($(ECC_SIM),)
sim: ecc-sim
else
sim: $(TB_BIN)
	@$(TB_BIN) +T=$(T) +BITS=$(BITS) +SEED=$(SEED)
endif

# A failing engine list still lets the ECC bench run, and either fails the target.
test: $(TB_BIN) unit
	@status=0; bash dv/run_tests.sh $(TB_BIN) dv/tests/test_list.txt $(BUILD)/test || status=1; \
	$(MAKE) --no-print-directory ecc-test || status=1; exit $$status

cycles: $(TB_BIN)
	@status=0; bash dv/run_cycles.sh $(TB_BIN) $(BUILD) || status=1; \
	$(MAKE) --no-print-directory ecc-cycles || status=1; exit $$status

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
	@TMPDIR=/tmp bash syn/elab.sh $(BUILD)/elab $(DESIGNS)

# SYNTHESIS AND TIMING
# Both blocks in turn, each into its own folder (build/synth for the engine,
# whose netlist make gls reads, build/synth_rpk_ecc_top for the other), or
# SYNTH_TOP=<top> alone. A failing check of either block fails the target.
SYNTH_TOP ?=
SYNTH_TOPS := $(or $(SYNTH_TOP),$(foreach design,$(DESIGNS),$(lastword $(subst :, ,$(design)))))
synth_f = $(patsubst %:$(1),%,$(filter %:$(1),$(DESIGNS)))
synth_out = $(BUILD)/synth$(if $(filter-out rpk_top,$(1)),_$(1))

synth:
	@status=0; $(foreach top,$(SYNTH_TOPS), \
	if [ -z "$(call synth_f,$(top))" ]; then \
	  echo "synth: no file list for $(top)"; echo "RESULT FAIL synth_filelist"; status=1; \
	else \
	  echo "synth: $(top)"; mkdir -p $(call synth_out,$(top)); \
	  TMPDIR=/tmp bash syn/synth.sh $(call synth_f,$(top)) $(call synth_out,$(top)) $(top) || status=1; \
	fi;) exit $$status

# COVERAGE
# Line, branch and cover-point coverage over the test list and the unit benches.
coverage:
	@bash dv/run_coverage.sh $(BUILD)/coverage

# FORMAL PROOFS
formal:
	@TMPDIR=/tmp bash dv/formal/run.sh $(BUILD)/formal

# EQUIVALENCE TO THE RELEASE
# Proves each unit changed since the release equivalent to it with eqy, so its
# layout still stands. It takes about ten minutes and is not run in CI.
EQUIV_REV ?= 7e997f2
EQUIV_UNITS := expseq addinv host pwr mont_pair

equiv:
	@status=0; for unit in $(EQUIV_UNITS); do \
	  bash dv/run_equiv.sh $$unit $(BUILD)/equiv $(EQUIV_REV) || status=1; \
	done; exit $$status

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
