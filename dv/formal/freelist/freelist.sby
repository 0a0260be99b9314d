[options]
mode bmc
depth 33

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the random fill of the RAM models, which only simulation wants
read_slang -DSYNTHESIS -f rtl/mtm_common.f mtm_freelist_formal.sv --top mtm_freelist_formal -G INVARIANTS=0
prep -top mtm_freelist_formal
# Map the RAMs to flops, which the solver handles faster than arrays
flatten
memory_map
opt -fast

[files]
rtl ../../../rtl
mtm_freelist_formal.sv
