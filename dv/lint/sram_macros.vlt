`verilator_config

// The black-box declarations of every SRAM macro share one file, named after none of them
lint_off -rule DECLFILENAME -file "*rtl/common/mtm_sram_macros_bb.v"
