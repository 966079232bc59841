// The engine's interfaces name a signal abort, which Verilator flags as a C++ word.
-Wno-SYMRSVDWORD
rtl/pkg/rpk_pkg.sv
rtl/ecc/rpk_ecc_pkg.sv
rtl/ecc/rpk_ecc_curve_pkg.sv
rtl/if/rpk_spad_if.sv
rtl/if/rpk_ecc_rf_if.sv
rtl/if/rpk_ecc_rf_port_if.sv
rtl/if/rpk_ecc_mul_if.sv
rtl/wrap/rpk_rf_1r1w.sv
rtl/wrap/rpk_clock_gate.sv
rtl/mont/rpk_mont_pkg.sv
rtl/mont/rpk_mont_mul64.sv
rtl/mont/rpk_mont_mul_lo.sv
rtl/mont/rpk_mont.sv
rtl/mont/rpk_mont_gen.sv
rtl/ecc/rpk_ecc_rf_bank.sv
rtl/ecc/rpk_ecc_rf.sv
rtl/ecc/rpk_ecc_mul.sv
dv/checkers/rpk_mont_checker.sv
dv/checkers/rpk_mont_pair_checker.sv
dv/checkers/rpk_mont_fifo_checker.sv
dv/checkers/rpk_mont_bind.sv
dv/checkers/rpk_ecc_rf_checker.sv
dv/checkers/rpk_ecc_mul_checker.sv
dv/unit/mont/rpk_mont_idle_check.sv
dv/unit/ecc_mul/rpk_ecc_mul_tb.sv
