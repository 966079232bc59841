ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit_mont
JOBS  ?= 2
SEED  ?= 1
COVERAGE ?=
COVERAGE_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user)

TB_BIN := $(BUILD)/Vrpk_mont_pair_tb
SOURCES := $(shell grep -hv -e '^-' -e '^//' $(ROOT)/dv/unit/mont/rpk_mont_unit.f $(ROOT)/rtl/mont/rpk_mont.f)

.PHONY: test build

build: $(TB_BIN)

# Ungrouped C++ lets ccache reuse the unchanged files of a mutant copy, and
# the per-cycle code is left unoptimized because the bench runs for seconds.
$(TB_BIN): $(addprefix $(ROOT)/,$(SOURCES))
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator --binary --timing -j $(JOBS) --output-groups 0 -MAKEFLAGS OPT_FAST=-O0 --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) \
	  --top-module rpk_mont_pair_tb -Mdir $(BUILD) -f dv/unit/mont/rpk_mont_unit.f \
	  > $(BUILD)/build.log 2>&1 || { tail -30 $(BUILD)/build.log; exit 1; }

test: $(TB_BIN)
	@cd $(ROOT) && $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/run.dat) > $(BUILD)/run.log 2>&1 \
	  || { grep -m10 -E 'FAIL|Error|Assertion' $(BUILD)/run.log; exit 1; }
	@grep -q '^PASS rpk_mont_pair_tb' $(BUILD)/run.log || { echo "mont: no pass line"; exit 1; }
	@grep '^PRODUCT_CYCLES' $(BUILD)/run.log
