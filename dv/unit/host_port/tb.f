rtl/mcc_pkg.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_hp_split.sv
rtl/mcc_hp_rorder.sv
rtl/mcc_hp_border.sv
rtl/mcc_host_port.sv
dv/unit/host_port/tb_host_port.sv
