# Reachability in the row-hammer bound harness: a full request
# queue stopping issue, a refresh forced by the spill value, and a table
# clear while a refresh is pending
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS mcc_ram_1r1w.sv mcc_rh_queue.sv mcc_rh_table.sv mcc_rowhammer.sv fv_rowhammer_bound.sv --top fv_rowhammer_bound
prep -top fv_rowhammer_bound

[files]
../../rtl/mcc_ram_1r1w.sv
../../rtl/mcc_rh_queue.sv
../../rtl/mcc_rh_table.sv
../../rtl/mcc_rowhammer.sv
fv_rowhammer_bound.sv
