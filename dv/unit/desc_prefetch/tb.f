rtl/mcc_pkg.sv
rtl/mcc_desc_prefetch.sv
dv/unit/desc_prefetch/tb_desc_prefetch.sv
