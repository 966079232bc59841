[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top rpk_fw_mover_top rpk_pkg.sv rpk_expseq_pkg.sv rpk_buf_if.sv rpk_expseq_mover.sv rpk_fw_mover_props.sv rpk_fw_mover_top.sv
prep -top rpk_fw_mover_top

[files]
../../rtl/pkg/rpk_pkg.sv
../../rtl/expseq/rpk_expseq_pkg.sv
../../rtl/if/rpk_buf_if.sv
../../rtl/expseq/rpk_expseq_mover.sv
rpk_fw_mover_props.sv
rpk_fw_mover_top.sv
