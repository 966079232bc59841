[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -G Declassify=1 --top rpk_fw_spad_miter rpk_pkg.sv rpk_spad_if.sv rpk_sweep_if.sv rpk_key_if.sv rpk_ram_sp.sv rpk_spad.sv rpk_fw_spad_miter.sv
prep -top rpk_fw_spad_miter
memory_map

[files]
../../rtl/pkg/rpk_pkg.sv
../../rtl/if/rpk_spad_if.sv
../../rtl/if/rpk_sweep_if.sv
../../rtl/if/rpk_key_if.sv
../../rtl/wrap/rpk_ram_sp.sv
../../rtl/spad/rpk_spad.sv
rpk_fw_spad_miter.sv
