# Malaga-TM synthesis

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]

# Libraries, standard cells first because the first one sets the units
set_thread_count [setting SYNTH_THREADS 1]
foreach library [concat [setting SYNTH_LIBS] [setting SYNTH_MACRO_LIBS]] {
  read_liberty $library
}
foreach lef [setting SYNTH_LEFS] {
  read_lef $lef
}
if {[setting SYNTH_DONT_USE] ne ""} {
  set_dont_use [setting SYNTH_DONT_USE]
}

# Design
set options [list -top $top]
foreach folder [setting SYNTH_INCDIRS] {
  lappend options -include $folder
}
foreach param [setting SYNTH_PARAMS] {
  lappend options -parameter $param
}
read_rtl {*}$options [setting SYNTH_SOURCES]

# Keep register polarity so that the equivalence check can pair registers
set_design_rules -same_polarity
read_sdc [setting SYNTH_SDC]

# Aim at 85% of the period. Synthesis trims every path until its layout estimate just
# meets, which left the ideal-wire figure of the full top 1.8 ns short; the tighter aim
# halves that for 0.01% more area.
set_layout_estimate -figures {aim 0.85}
synthesize -stages $out/stages

# Reports
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate > $out/estimate.txt
report_checks -path_count 10 > $out/paths.txt

# Count flip-flops and latches apart from the SRAM macros
proc count_cells {cells want_macros} {
  set count 0
  foreach cell $cells {
    set macro [expr {[get_property $cell is_macro] || [get_property $cell is_memory]}]
    if {$macro == $want_macros} {
      incr count
    }
  }
  return $count
}

set handle [open $out/figures.txt w]
puts $handle "flops [count_cells [all_registers -edge_triggered -cells] 0]"
puts $handle "latches [count_cells [all_registers -level_sensitive -cells] 0]"
puts $handle "macros [count_cells [get_cells *] 1]"
puts $handle "worst_slack [worst_slack -max]"
close $handle

write_netlist $out/$top.v
