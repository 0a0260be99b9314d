[options]
mode cover
vcd_sim on
depth 44

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the random fill of the RAM models, which only simulation wants
read_slang -DSYNTHESIS -f rtl/mtm_top.f mtm_sched_formal.sv --top mtm_sched_formal -G CHECK_DEFICIT=0 -G QUEUE_W=2
prep -top mtm_sched_formal
# Map the RAMs to flops, which the solver handles faster than arrays
flatten
memory_map
opt -fast

[files]
rtl ../../../rtl
mtm_sched_formal.sv
