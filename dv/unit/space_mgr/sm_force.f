rtl/mcc_pkg.sv
rtl/mcc_sm_pkg.sv
rtl/mcc_sm_cand.sv
dv/unit/space_mgr/tb_sm_force.sv
