rtl/mcc_sm_stack.sv
dv/formal/fv_chunk_conservation.sv
dv/unit/space_mgr/tb_chunk_conservation.sv
