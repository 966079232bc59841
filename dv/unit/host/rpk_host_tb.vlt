`verilator_config

// The unit bench compiles only the host's share of the shared package.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/rpk_pkg.sv"

// abort is a signal of the shared interfaces and is never used as a C++ name.
lint_off -rule SYMRSVDWORD -file "*/rtl/if/*.sv"
