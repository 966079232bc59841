ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/host/unit
SEEDS ?= 1 2 3 4
COVERAGE ?=
# The coverage counters keep Verilator from splitting the scheduler's sweep
# block, so it reports a loop through sweep_owed that the plain build does
# not see. The warning costs only speed.
COVERAGE_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user -Wno-UNOPTFLAT)

SOURCES := \
	$(ROOT)/rtl/pkg/rpk_pkg.sv \
	$(ROOT)/rtl/expseq/rpk_expseq_pkg.sv \
	$(ROOT)/rtl/if/rpk_dma_if.sv \
	$(ROOT)/rtl/if/rpk_job_if.sv \
	$(ROOT)/rtl/if/rpk_sweep_if.sv \
	$(ROOT)/rtl/if/rpk_key_if.sv \
	$(ROOT)/rtl/if/rpk_pwr_if.sv \
	$(ROOT)/rtl/host/rpk_host_pkg.sv \
	$(ROOT)/rtl/host/rpk_host_regs.sv \
	$(ROOT)/rtl/host/rpk_host_decode.sv \
	$(ROOT)/rtl/host/rpk_host_sched.sv \
	$(ROOT)/rtl/host/rpk_host.sv \
	$(ROOT)/dv/checkers/rpk_host_checker.sv \
	$(ROOT)/dv/checkers/rpk_firewall_checker.sv \
	$(ROOT)/dv/unit/host/rpk_host_tb.sv

WAIVERS := $(ROOT)/dv/unit/host/rpk_host_tb.vlt

# Ungrouped C++ lets ccache reuse the unchanged files of a mutant copy, and
# the per-cycle code is left unoptimized because the bench runs for seconds.
VERILATOR_FLAGS := --binary --timing --assert -j 2 --output-groups 0 -MAKEFLAGS OPT_FAST=-O0 --x-assign unique --x-initial unique $(COVERAGE_FLAGS) \
	--top-module rpk_host_tb

.PHONY: test lint build

build: $(BUILD)/Vrpk_host_tb

test: $(BUILD)/Vrpk_host_tb
	@set -e; for seed in $(SEEDS); do \
	  $(BUILD)/Vrpk_host_tb +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/seed$$seed.dat) > $(BUILD)/seed$$seed.log 2>&1 || true; \
	  grep -E '^(PASS|FAIL)|checks' $(BUILD)/seed$$seed.log; \
	  grep -q '^PASS rpk_host_tb' $(BUILD)/seed$$seed.log || { echo "seed $$seed failed"; exit 1; }; \
	done

$(BUILD)/Vrpk_host_tb: $(SOURCES) $(WAIVERS)
	@mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) -Mdir $(BUILD)/obj $(WAIVERS) $(SOURCES)
	cp $(BUILD)/obj/Vrpk_host_tb $@

lint:
	verilator --lint-only -Wall --assert --timing --top-module rpk_host_tb $(WAIVERS) $(SOURCES)
	slang --top rpk_host_tb $(SOURCES)
