[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the random fill of the RAM models, which only simulation wants
read_slang -DSYNTHESIS -f rtl/mtm_common.f mtm_freelist_formal.sv --top mtm_freelist_formal -G IDX_W=3
prep -top mtm_freelist_formal
# Map the RAMs to flops, which the solver handles faster than arrays
flatten
memory_map
opt -fast

[files]
rtl ../../../rtl
mtm_freelist_formal.sv
