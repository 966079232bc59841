+incdir+dv/tests
dv/model/rpk_model_pkg.sv
dv/tb/rpk_tb_pkg.sv
dv/checkers/rpk_axi_checker.sv
dv/checkers/rpk_apb_checker.sv
dv/tb/rpk_axi_mem.sv
dv/tb/rpk_trng_model.sv
dv/tb/rpk_km_model.sv
dv/tb/rpk_key_scoreboard.sv
dv/tb/rpk_qch_model.sv
dv/tb/rpk_toggle_monitor.sv
dv/tb/rpk_host_idle_monitor.sv
dv/tb/rpk_clear_monitor.sv
dv/tb/rpk_work_monitor.sv
dv/tb/rpk_cover_monitor.sv
dv/tb/rpk_tb.sv
