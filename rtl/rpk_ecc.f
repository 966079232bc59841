rtl/pkg/rpk_pkg.sv
rtl/ecc/rpk_ecc_pkg.sv
rtl/ecc/rpk_ecc_curve_pkg.sv
rtl/host/rpk_host_pkg.sv
rtl/dma/rpk_dma_pkg.sv
rtl/mont/rpk_mont_pkg.sv
rtl/if/rpk_spad_if.sv
rtl/if/rpk_job_if.sv
rtl/if/rpk_dma_if.sv
rtl/if/rpk_sweep_if.sv
rtl/if/rpk_key_if.sv
rtl/if/rpk_pwr_if.sv
rtl/if/rpk_ecc_rf_if.sv
rtl/if/rpk_ecc_rf_port_if.sv
rtl/if/rpk_ecc_mul_if.sv
rtl/if/rpk_ecc_alu_if.sv
rtl/wrap/rpk_rf_1r1w.sv
rtl/wrap/rpk_clock_gate.sv
rtl/wrap/rpk_sync.sv
rtl/host/rpk_host_regs.sv
rtl/host/rpk_host_sched.sv
rtl/host/rpk_host.sv
rtl/dma/rpk_dma_fifo.sv
rtl/dma/rpk_dma_burst.sv
rtl/dma/rpk_dma_load.sv
rtl/dma/rpk_dma_store.sv
rtl/dma/rpk_dma_write.sv
rtl/dma/rpk_dma.sv
rtl/mont/rpk_mont_mul64.sv
rtl/mont/rpk_mont_mul_lo.sv
rtl/mont/rpk_mont_gen.sv
rtl/mont/rpk_mont.sv
rtl/ecc/rpk_ecc_rf_bank.sv
rtl/ecc/rpk_ecc_rf.sv
rtl/ecc/rpk_ecc_mul.sv
rtl/ecc/rpk_ecc_alu.sv
rtl/ecc/rpk_ecc_rom.sv
rtl/ecc/rpk_ecc_seq_issue.sv
rtl/ecc/rpk_ecc_seq_scalar.sv
rtl/ecc/rpk_ecc_seq.sv
rtl/ecc/rpk_ecc_decode.sv
rtl/pwr/rpk_pwr.sv
rtl/top/rpk_ecc_top.sv
