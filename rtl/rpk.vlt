`verilator_config
// Package constants serve every unit and the testbench. The error response
// codes and the slot and scratch sizes are read only by the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rpk_pkg.sv"

// "abort" is the specification's name for the flush signals. It clashes only
// with a C++ library name, and Verilator renames it in the model.
lint_off -rule SYMRSVDWORD -file "*rtl/if/*" -match "*abort*"
