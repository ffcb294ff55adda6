rtl/mcc_pkg.sv
rtl/mcc_tp_pkg.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_hazard_chain.sv
rtl/mcc_tp_line_check.sv
rtl/mcc_tp_oldest.sv
rtl/mcc_tp_bc_open.sv
rtl/mcc_tp_bc_groups.sv
rtl/mcc_tp_bc_read.sv
rtl/mcc_tp_burst_check.sv
dv/unit/tracker/tb_hazard.sv
