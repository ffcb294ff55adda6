rtl/mcc_ram_1r1w.sv
rtl/mcc_rh_queue.sv
rtl/mcc_rh_table.sv
rtl/mcc_rowhammer.sv
dv/formal/fv_rowhammer_bound.sv
dv/unit/rowhammer/tb_rowhammer_bound.sv
