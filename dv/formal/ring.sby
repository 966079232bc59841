[tasks]
prove
progress
addr
cover
reach
wrap

[options]
prove: mode prove
progress: mode prove
addr: mode bmc
addr: depth 24
cover: mode cover
cover: depth 20
reach: mode cover
reach: depth 40
wrap: mode cover
wrap: depth 32

[engines]
prove: abc pdr
progress: abc pdr
addr: abc bmc3
cover: btor btormc
reach: btor btormc
wrap: btor btormc

[script]
prove: read_slang rpk_pkg.sv rpk_host_pkg.sv rpk_dma_if.sv rpk_job_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_pwr_if.sv rpk_sync.sv rpk_clock_gate.sv rpk_pwr.sv rpk_host_regs.sv rpk_host_decode.sv rpk_host_sched.sv rpk_host.sv rpk_ring_ghost.sv rpk_ring_props.sv rpk_ring_formal.sv --top rpk_ring_formal
progress: read_slang -DRING_PROGRESS rpk_pkg.sv rpk_host_pkg.sv rpk_dma_if.sv rpk_job_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_pwr_if.sv rpk_sync.sv rpk_clock_gate.sv rpk_pwr.sv rpk_host_regs.sv rpk_host_decode.sv rpk_host_sched.sv rpk_host.sv rpk_ring_ghost.sv rpk_ring_props.sv rpk_ring_formal.sv --top rpk_ring_formal
addr: read_slang -DRING_ADDR rpk_pkg.sv rpk_host_pkg.sv rpk_dma_if.sv rpk_job_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_pwr_if.sv rpk_sync.sv rpk_clock_gate.sv rpk_pwr.sv rpk_host_regs.sv rpk_host_decode.sv rpk_host_sched.sv rpk_host.sv rpk_ring_ghost.sv rpk_ring_props.sv rpk_ring_formal.sv --top rpk_ring_formal
cover: read_slang rpk_pkg.sv rpk_host_pkg.sv rpk_dma_if.sv rpk_job_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_pwr_if.sv rpk_sync.sv rpk_clock_gate.sv rpk_pwr.sv rpk_host_regs.sv rpk_host_decode.sv rpk_host_sched.sv rpk_host.sv rpk_ring_ghost.sv rpk_ring_props.sv rpk_ring_formal.sv --top rpk_ring_formal
reach: read_slang -DRING_PROGRESS rpk_pkg.sv rpk_host_pkg.sv rpk_dma_if.sv rpk_job_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_pwr_if.sv rpk_sync.sv rpk_clock_gate.sv rpk_pwr.sv rpk_host_regs.sv rpk_host_decode.sv rpk_host_sched.sv rpk_host.sv rpk_ring_ghost.sv rpk_ring_props.sv rpk_ring_formal.sv --top rpk_ring_formal
wrap: read_slang -DRING_WRAP rpk_pkg.sv rpk_host_pkg.sv rpk_dma_if.sv rpk_job_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_pwr_if.sv rpk_sync.sv rpk_clock_gate.sv rpk_pwr.sv rpk_host_regs.sv rpk_host_decode.sv rpk_host_sched.sv rpk_host.sv rpk_ring_ghost.sv rpk_ring_props.sv rpk_ring_formal.sv --top rpk_ring_formal
prep -top rpk_ring_formal
cutpoint w:u_host.decode_valid w:u_host.decode_status w:u_host.decode_job w:u_host.load_used w:u_host.load_cmd w:u_host.store_cmd

[files]
../../rtl/pkg/rpk_pkg.sv
../../rtl/host/rpk_host_pkg.sv
../../rtl/if/rpk_dma_if.sv
../../rtl/if/rpk_job_if.sv
../../rtl/if/rpk_sweep_if.sv
../../rtl/if/rpk_key_if.sv
../../rtl/if/rpk_pwr_if.sv
../../rtl/wrap/rpk_sync.sv
../../rtl/wrap/rpk_clock_gate.sv
../../rtl/pwr/rpk_pwr.sv
../../rtl/host/rpk_host_regs.sv
../../rtl/host/rpk_host_decode.sv
../../rtl/host/rpk_host_sched.sv
../../rtl/host/rpk_host.sv
../checkers/rpk_ring_ports.svh
../checkers/rpk_ring_bind.svh
../checkers/rpk_ring_ghost.sv
rpk_ring_props.sv
rpk_ring_formal.sv
