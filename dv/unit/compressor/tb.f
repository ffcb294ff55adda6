rtl/mcc_pkg.sv
rtl/mcc_compressor.sv
rtl/mcc_decompressor.sv
dv/unit/compressor/tb_compressor.sv
