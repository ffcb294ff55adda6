[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS mcc_pkg.sv mcc_tp_pkg.sv mcc_ram_1r1w.sv mcc_hazard_chain.sv mcc_tp_bc_open.sv mcc_tp_bc_groups.sv mcc_tp_bc_read.sv mcc_tp_burst_check.sv fv_burst_exclusive.sv --top fv_burst_exclusive
prep -top fv_burst_exclusive

[files]
../../rtl/mcc_pkg.sv
../../rtl/mcc_tp_pkg.sv
../../rtl/mcc_ram_1r1w.sv
../../rtl/mcc_hazard_chain.sv
../../rtl/mcc_tp_bc_open.sv
../../rtl/mcc_tp_bc_groups.sv
../../rtl/mcc_tp_bc_read.sv
../../rtl/mcc_tp_burst_check.sv
fv_burst_exclusive.sv
