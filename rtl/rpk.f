rtl/pkg/rpk_pkg.sv
rtl/if/rpk_spad_if.sv
rtl/if/rpk_buf_if.sv
rtl/if/rpk_pair_if.sv
rtl/if/rpk_addinv_if.sv
rtl/if/rpk_job_if.sv
rtl/if/rpk_dma_if.sv
rtl/if/rpk_sweep_if.sv
rtl/wrap/rpk_ram_sp.sv
rtl/wrap/rpk_rf_1r1w.sv
rtl/wrap/rpk_clock_gate.sv
rtl/wrap/rpk_sync.sv
rtl/top/rpk_top.sv
