[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS mcc_pkg.sv mcc_gf_pkg.sv mcc_ck_check.sv mcc_ck_syndrome.sv mcc_ck_locate.sv fv_chipkill_one_device.sv --top fv_chipkill_one_device
prep -top fv_chipkill_one_device

[files]
../../rtl/mcc_pkg.sv
../../rtl/mcc_gf_pkg.sv
../../rtl/mcc_ck_check.sv
../../rtl/mcc_ck_syndrome.sv
../../rtl/mcc_ck_locate.sv
fv_chipkill_one_device.sv
