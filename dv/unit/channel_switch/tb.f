rtl/mcc_pkg.sv
rtl/mcc_cs_rsp_queue.sv
rtl/mcc_channel_switch.sv
dv/unit/channel_switch/tb_cs_bench.sv
dv/unit/channel_switch/tb_channel_switch.sv
