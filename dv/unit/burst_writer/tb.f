rtl/mcc_pkg.sv
rtl/mcc_tp_pkg.sv
rtl/mcc_bw_pkg.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_fifo.sv
rtl/mcc_bw_state.sv
rtl/mcc_bw_pick.sv
rtl/mcc_bw_read.sv
rtl/mcc_bw_build.sv
rtl/mcc_bw_mark.sv
rtl/mcc_bw_done.sv
rtl/mcc_bw_merge.sv
rtl/mcc_burst_writer.sv
dv/unit/burst_writer/tb_burst_writer.sv
