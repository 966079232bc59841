ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/pwr
JOBS  ?= 2
COVERAGE ?=
COVERAGE_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user)

RTL := $(ROOT)/rtl/pkg/rpk_pkg.sv \
       $(ROOT)/rtl/if/rpk_pwr_if.sv \
       $(ROOT)/rtl/wrap/rpk_sync.sv \
       $(ROOT)/rtl/wrap/rpk_clock_gate.sv \
       $(ROOT)/rtl/pwr/rpk_pwr.sv
DV  := $(ROOT)/dv/checkers/rpk_pwr_checker.sv \
       $(ROOT)/dv/unit/pwr/rpk_pwr_tb.sv

.PHONY: test lint build

build: $(BUILD)/obj/Vrpk_pwr_tb

# Ungrouped C++ lets ccache reuse the unchanged files of a mutant copy, and
# the per-cycle code is left unoptimized because the bench runs for seconds.
$(BUILD)/obj/Vrpk_pwr_tb: $(RTL) $(DV)
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -O2 -j $(JOBS) --output-groups 0 -MAKEFLAGS OPT_FAST=-O0 -Wno-fatal \
	  -x-assign unique -x-initial unique $(COVERAGE_FLAGS) \
	  --top-module rpk_pwr_tb -Mdir $(BUILD)/obj $(RTL) $(DV)

test: $(BUILD)/obj/Vrpk_pwr_tb
	$(BUILD)/obj/Vrpk_pwr_tb +verilator+rand+reset+2 +verilator+seed+5 \
	  $(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/pwr.dat)

lint:
	verilator --lint-only -Wall --top-module rpk_pwr_tb $(ROOT)/dv/unit/pwr/lint.vlt $(RTL) $(DV)
	slang --top rpk_pwr_tb $(RTL) $(DV)
