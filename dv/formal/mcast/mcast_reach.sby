# known: the bounded depth of 40 does not reach every buffer held or the return of a flushed and read two-copy packet
[options]
mode cover
vcd_sim on
depth 40

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the random fill of the RAM models, which only simulation wants
read_slang -DSYNTHESIS -f rtl/mtm_top.f mtm_mcast_formal.sv --top mtm_mcast_formal
prep -top mtm_mcast_formal
# Map the RAMs to flops, which the solver handles faster than arrays
flatten
memory_map
opt -fast

[files]
rtl ../../../rtl
mtm_mcast_formal.sv
