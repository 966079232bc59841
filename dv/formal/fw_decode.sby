[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang --top rpk_host_decode rpk_pkg.sv rpk_host_pkg.sv rpk_host_decode.sv rpk_fw_decode_props.sv
prep -top rpk_host_decode

[files]
../../rtl/pkg/rpk_pkg.sv
../../rtl/host/rpk_host_pkg.sv
../../rtl/host/rpk_host_decode.sv
rpk_fw_decode_props.sv
