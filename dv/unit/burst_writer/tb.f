rtl/mcc_pkg.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_bw_merge.sv
rtl/mcc_burst_writer.sv
dv/unit/burst_writer/tb_burst_writer.sv
