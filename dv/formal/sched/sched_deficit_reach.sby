# known: the bounded depth of 26 does not reach a finished turn of both beams, first reached at step 31
[options]
mode cover
vcd_sim on
depth 26

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the random fill of the RAM models, which only simulation wants
read_slang -DSYNTHESIS -f rtl/mtm_top.f mtm_sched_formal.sv --top mtm_sched_formal -G CHECK_SERVICE=0
prep -top mtm_sched_formal
# Map the RAMs to flops, which the solver handles faster than arrays
flatten
memory_map
opt -fast

[files]
rtl ../../../rtl
mtm_sched_formal.sv
