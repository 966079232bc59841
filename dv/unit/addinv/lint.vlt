`verilator_config
// The shared package also holds the other units' constants, which this unit-level lint does not elaborate.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/rpk_pkg.sv"
// The shared command interface names its abort pulse abort, a C++ library name.
lint_off -rule SYMRSVDWORD -file "*/rtl/if/rpk_addinv_if.sv"
