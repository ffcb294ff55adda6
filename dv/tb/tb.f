-f rtl/mcc_rtl.f
dv/tb/mcc_tb_pkg.sv
+incdir+dv/tb
dv/tb/mcc_host_axi.sv
dv/tb/mcc_lite_bfm.sv
dv/tb/mcc_ddr5_model.sv
dv/tb/mcc_tb_progress.sv
dv/tb/mcc_chunk_check.sv
dv/tb/mcc_rh_bound_check.sv
dv/tb/mcc_mark_check.sv
dv/tb/mcc_park_check.sv
dv/tb/mcc_port_check.sv
dv/tb/mcc_bw_group_check.sv
dv/tb/mcc_tb_binds.sv
dv/tb/mcc_tb_probe.sv
dv/tb/tb_top.sv
