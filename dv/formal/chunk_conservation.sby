# Free plus allocated chunks equal the total, and no chunk is held twice,
# for the free-chunk stack at 8 chunks, 8 on-chip entries and blocks of 2.
# Bounded proof to depth 20 from reset; chunk_conservation_cover.sby shows
# that a spill and a refill of a spilled block are reached within 13 steps.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mcc_sm_stack.sv fv_chunk_conservation.sv --top fv_chunk_conservation
prep -top fv_chunk_conservation

[files]
../../rtl/mcc_sm_stack.sv
fv_chunk_conservation.sv
