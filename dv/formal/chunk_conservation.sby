# Free plus allocated chunks equal the total, and no chunk is held twice,
# for the free-chunk stack at 12 chunks, 8 on-chip entries and blocks of 2,
# with any DRAM delay. Unbounded proof by 2-induction.
[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mcc_sm_stack.sv fv_chunk_conservation.sv --top fv_chunk_conservation
prep -top fv_chunk_conservation

[files]
../../rtl/mcc_sm_stack.sv
fv_chunk_conservation.sv
