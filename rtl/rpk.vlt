`verilator_config
// Package constants serve every unit and the testbench, and some of them
// are used only by opcodes that are not in this build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rpk_pkg.sv"

// "abort" is the specification's name for the flush signals. It clashes only
// with a C++ library name, and Verilator renames it in the model.
lint_off -rule SYMRSVDWORD -file "*rtl/if/*" -match "*abort*"

// The clock gates that use test_en and the per-instance busy flags belong to
// power control, which is not in this build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rpk_top.sv" -match "*test_en*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rpk_pair_if.sv" -match "*busy*"

// The job's slot and flags are decoded by the host. The sequencer uses them
// only in the secret-path routines, which are not in this build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rpk_job_if.sv" -match "*params*"
