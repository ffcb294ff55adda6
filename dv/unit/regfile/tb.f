rtl/mcc_pkg.sv
rtl/mcc_reg_pkg.sv
rtl/mcc_fifo.sv
rtl/mcc_rf_log.sv
rtl/mcc_regfile.sv
dv/unit/regfile/tb_regfile.sv
