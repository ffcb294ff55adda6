rtl/mcc_pkg.sv
rtl/mcc_gf_pkg.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_fifo.sv
rtl/mcc_ck_syndrome.sv
rtl/mcc_ck_locate.sv
rtl/mcc_ck_check.sv
rtl/mcc_ck_encode.sv
rtl/mcc_chipkill.sv
rtl/mcc_rh_queue.sv
rtl/mcc_rh_table.sv
rtl/mcc_rowhammer.sv
rtl/mcc_addr_map.sv
rtl/mcc_ma_age.sv
rtl/mcc_ma_select.sv
rtl/mcc_ma_idpool.sv
rtl/mcc_ma_skid.sv
rtl/mcc_ma_resp.sv
rtl/mcc_mem_arbiter.sv
dv/unit/mem_arbiter/tb_mem_arbiter.sv
