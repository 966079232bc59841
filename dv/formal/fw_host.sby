[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rpk_fw_host_top rpk_pkg.sv rpk_host_pkg.sv rpk_dma_if.sv rpk_job_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_pwr_if.sv rpk_host_regs.sv rpk_host_sched.sv rpk_host_decode.sv rpk_host.sv rpk_fw_sched_props.sv rpk_fw_host_top.sv
prep -top rpk_fw_host_top

[files]
../../rtl/pkg/rpk_pkg.sv
../../rtl/host/rpk_host_pkg.sv
../../rtl/if/rpk_dma_if.sv
../../rtl/if/rpk_job_if.sv
../../rtl/if/rpk_sweep_if.sv
../../rtl/if/rpk_key_if.sv
../../rtl/if/rpk_pwr_if.sv
../../rtl/host/rpk_host_regs.sv
../../rtl/host/rpk_host_sched.sv
../../rtl/host/rpk_host_decode.sv
../../rtl/host/rpk_host.sv
rpk_fw_sched_props.sv
rpk_fw_host_top.sv
