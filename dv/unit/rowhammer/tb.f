rtl/mcc_ram_1r1w.sv
rtl/mcc_rh_queue.sv
rtl/mcc_rh_table.sv
rtl/mcc_rowhammer.sv
dv/unit/rowhammer/tb_rowhammer.sv
