# Reach check for the chunk conservation harness: a spill written back and
# a refill of that block landing on chip, both within depth 20.
[tasks]
cover

[options]
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mcc_sm_stack.sv fv_chunk_conservation.sv --top fv_chunk_conservation
prep -top fv_chunk_conservation

[files]
../../rtl/mcc_sm_stack.sv
fv_chunk_conservation.sv
