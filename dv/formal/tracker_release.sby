[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS mcc_pkg.sv mcc_tp_pkg.sv mcc_tp_alloc.sv mcc_tp_slot.sv fv_tracker_release.sv --top fv_tracker_release
prep -top fv_tracker_release

[files]
../../rtl/mcc_pkg.sv
../../rtl/mcc_tp_pkg.sv
../../rtl/mcc_tp_alloc.sv
../../rtl/mcc_tp_slot.sv
fv_tracker_release.sv
