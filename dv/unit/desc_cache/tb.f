+incdir+dv/unit/desc_cache
rtl/mcc_pkg.sv
rtl/mcc_dc_pkg.sv
rtl/mcc_ram_1rw.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_fifo.sv
rtl/mcc_dc_place.sv
rtl/mcc_dc_wbuf.sv
rtl/mcc_dc_wbq.sv
rtl/mcc_dc_mshr.sv
rtl/mcc_dc_mshr_hold.sv
rtl/mcc_dc_mshr_list.sv
rtl/mcc_dc_probe.sv
rtl/mcc_dc_select.sv
rtl/mcc_dc_state.sv
rtl/mcc_dc_outq.sv
rtl/mcc_dc_flush.sv
rtl/mcc_dc_mark.sv
rtl/mcc_dc_arb.sv
rtl/mcc_dc_cmp.sv
rtl/mcc_dc_update.sv
rtl/mcc_dc_dsreq.sv
rtl/mcc_dc_lock.sv
rtl/mcc_desc_cache.sv
dv/unit/desc_cache/tb_desc_cache.sv
