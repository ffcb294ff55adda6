rtl/mcc_tp_oldest.sv
dv/unit/tracker/tb_tp_oldest.sv
