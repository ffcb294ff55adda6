rtl/mcc_pkg.sv
rtl/mcc_gf_pkg.sv
rtl/mcc_ck_check.sv
rtl/mcc_ck_encode.sv
rtl/mcc_ck_syndrome.sv
rtl/mcc_ck_locate.sv
rtl/mcc_chipkill.sv
dv/unit/chipkill/tb_chipkill.sv
