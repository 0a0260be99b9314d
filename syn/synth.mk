# Synthesis and layout settings for IHP SG13G2

KIT      := $(PDK_ROOT)/ihp-sg13g2/libs.ref

# Slow corner (1.08 V, 125 C) for synthesis and the flip-flop count
SYNTH_LIBS := $(KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
MACRO_LIBS  = $(sort $(wildcard $(KIT)/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))
SYNTH_LEFS := $(KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef $(KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SYNTH_SDC  := syn/mtm_top.sdc

# Cells kept out of the netlist, as in the kit's layout platform
DONT_USE_CELLS := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

FLOP_TARGET := 30000

# Layout
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC    := syn/mtm_top.sdc
