[options]
mode bmc
depth 33

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the random fill of the RAM models, which only simulation wants
read_slang -DSYNTHESIS -f rtl/mtm_top.f mtm_qman_formal.sv --top mtm_qman_formal
prep -top mtm_qman_formal
# Map the RAMs to flops, which the solver handles faster than arrays
flatten
memory_map
opt -fast

[files]
rtl ../../../rtl
mtm_qman_formal.sv
