rtl/mcc_pkg.sv
rtl/mcc_gf_pkg.sv
rtl/mcc_ck_check.sv
rtl/mcc_ck_syndrome.sv
rtl/mcc_ck_locate.sv
dv/formal/fv_chipkill_one_device.sv
dv/unit/chipkill/tb_ck_one_device.sv
