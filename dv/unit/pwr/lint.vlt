`verilator_config
// The shared package also holds the other units' constants, which this unit-level lint does not elaborate.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/rpk_pkg.sv"
// The reference model and the edge counters update in order inside one clocked process, and the counters start from their declared values.
lint_off -rule BLKSEQ -file "*/dv/unit/pwr/rpk_pwr_tb.sv"
lint_off -rule PROCASSINIT -file "*/dv/unit/pwr/rpk_pwr_tb.sv"
// A gate number is an int in the model functions, of which only the low bits index a gate.
lint_off -rule UNUSEDSIGNAL -file "*/dv/unit/pwr/rpk_pwr_tb.sv" -match "*'g'*"
