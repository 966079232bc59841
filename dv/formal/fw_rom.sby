[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top rpk_fw_rom_top rpk_pkg.sv rpk_expseq_pkg.sv rpk_expseq_rom.sv rpk_fw_rom_top.sv
prep -top rpk_fw_rom_top

[files]
../../rtl/pkg/rpk_pkg.sv
../../rtl/expseq/rpk_expseq_pkg.sv
../../rtl/expseq/rpk_expseq_rom.sv
rpk_fw_rom_top.sv
