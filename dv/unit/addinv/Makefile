ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/addinv
JOBS  ?= 2
COVERAGE ?=
COVERAGE_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user)

RTL := $(ROOT)/rtl/pkg/rpk_pkg.sv \
       $(ROOT)/rtl/if/rpk_addinv_if.sv \
       $(ROOT)/rtl/if/rpk_buf_if.sv \
       $(ROOT)/rtl/wrap/rpk_rf_1r1w.sv \
       $(ROOT)/rtl/addinv/rpk_addinv_pkg.sv \
       $(ROOT)/rtl/addinv/rpk_addinv_dp.sv \
       $(ROOT)/rtl/addinv/rpk_addinv_newton.sv \
       $(ROOT)/rtl/addinv/rpk_addinv.sv
DV  := $(ROOT)/dv/checkers/rpk_addinv_checker.sv \
       $(ROOT)/dv/unit/addinv/rpk_addinv_tb.sv

.PHONY: test lint build

build: $(BUILD)/obj/Vrpk_addinv_tb

# Ungrouped C++ lets ccache reuse the unchanged files of a mutant copy.
$(BUILD)/obj/Vrpk_addinv_tb: $(RTL) $(DV)
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -O2 -j $(JOBS) --output-groups 0 -Wno-fatal \
	  -x-assign unique -x-initial unique $(COVERAGE_FLAGS) \
	  --top-module rpk_addinv_tb -Mdir $(BUILD)/obj $(RTL) $(DV)

test: $(BUILD)/obj/Vrpk_addinv_tb
	$(BUILD)/obj/Vrpk_addinv_tb +verilator+rand+reset+2 +verilator+seed+7 \
	  +cases=$(ROOT)/dv/tests/cases \
	  $(if $(COVERAGE),+verilator+coverage+file+$(BUILD)/addinv.dat)

lint:
	verilator --lint-only -Wall --top-module rpk_addinv_tb $(ROOT)/dv/unit/addinv/lint.vlt $(RTL) $(DV)
	slang --top rpk_addinv_tb $(RTL) $(DV)
