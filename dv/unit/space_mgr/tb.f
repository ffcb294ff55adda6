rtl/mcc_pkg.sv
rtl/mcc_sm_pkg.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_sm_stack.sv
rtl/mcc_fifo.sv
rtl/mcc_sm_cand.sv
rtl/mcc_sm_full.sv
rtl/mcc_sm_recomp.sv
rtl/mcc_space_mgr.sv
dv/unit/space_mgr/tb_space_mgr.sv
