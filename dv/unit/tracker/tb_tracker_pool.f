rtl/mcc_pkg.sv
rtl/mcc_tp_pkg.sv
rtl/mcc_fifo.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_hazard_chain.sv
rtl/mcc_tp_alloc.sv
rtl/mcc_tp_slot.sv
rtl/mcc_tp_sched.sv
rtl/mcc_tp_cmp_path.sv
rtl/mcc_tp_return.sv
rtl/mcc_tp_status.sv
rtl/mcc_tp_errors.sv
rtl/mcc_tp_writes.sv
rtl/mcc_tp_oldest.sv
rtl/mcc_tp_wish.sv
rtl/mcc_tp_line_check.sv
rtl/mcc_tp_park_read.sv
rtl/mcc_tp_bc_open.sv
rtl/mcc_tp_bc_groups.sv
rtl/mcc_tp_bc_read.sv
rtl/mcc_tp_burst_check.sv
rtl/mcc_tracker_pool.sv
dv/unit/tracker/tp_codec_models.sv
dv/unit/tracker/tb_tracker_pool.sv
