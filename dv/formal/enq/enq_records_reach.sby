# known: the bounded depth of 28 does not reach all records live or the return of a two-copy chain
[options]
mode cover
vcd_sim on
depth 28

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the random fill of the RAM models, which only simulation wants
read_slang -DSYNTHESIS -f rtl/mtm_top.f mtm_enq_records_formal.sv --top mtm_enq_records_formal
prep -top mtm_enq_records_formal
# Map the RAMs to flops, which the solver handles faster than arrays
flatten
memory_map
opt -fast

[files]
rtl ../../../rtl
mtm_enq_records_formal.sv
