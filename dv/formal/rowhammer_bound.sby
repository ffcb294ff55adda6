# Activation bound of the row-hammer tracker at a small size: 2 banks of
# 4 rows, 2 table entries and a spill counter per bank, 3-bit counts
# (threshold 1 to 7), 2 queued requests, any clear interval. Unbounded
# proof by 3-induction.
[options]
mode prove
depth 3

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
