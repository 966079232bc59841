[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top rpk_fw_spad_top rpk_pkg.sv rpk_spad_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_ram_sp.sv rpk_spad.sv rpk_fw_spad_top.sv rpk_fw_spad_reach.sv
hierarchy -top rpk_fw_spad_top
cutpoint rpk_ram_sp
prep -top rpk_fw_spad_top

[files]
../../rtl/pkg/rpk_pkg.sv
../../rtl/if/rpk_spad_if.sv
../../rtl/if/rpk_sweep_if.sv
../../rtl/if/rpk_key_if.sv
../../rtl/wrap/rpk_ram_sp.sv
../../rtl/spad/rpk_spad.sv
rpk_fw_spad_top.sv
rpk_fw_spad_reach.sv
