# Synthesis of one unit for layout, with the stages and reference for the equivalence check.
set top $::env(PNR_TOP)
set out $::env(PNR_SYNTH_DIR)

# LIBRARIES
foreach lib $::env(PNR_SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# DESIGN
proc read_list {file} {
  set words {}
  set fh [open $file r]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line ne ""} {
      lappend words $line
    }
  }
  close $fh
  return $words
}
set sources {}
foreach source [read_list [file join $out sources.txt]] {
  lappend sources [file join $::env(ROOT) $source]
}
set includes {}
foreach folder [read_list [file join $out includes.txt]] {
  lappend includes -include [file join $::env(ROOT) $folder]
}

set_thread_count $::env(PNR_THREADS)
set_reset_inputs $::env(SYNTH_RESET)

# Registers keep their polarity so that the routed netlist can be proved against the RTL.
set_design_rules -same_polarity
read_rtl -top $top -ignore_assertions {*}$includes {*}$sources
read_sdc [file join $::env(ROOT) $::env(SYNTH_SDC)]

# The router buffers the ports, so the estimate counts those buffers too.
set_layout_estimate -port_buffer BUFx2_ASAP7_75t_R

# BUILD
write_reference -findings [file join $out ref.found] [file join $out ref.v]
synthesize -stages [file join $out stages]
write_netlist [file join $out $top.v]

# REPORTS
report_estimate > [file join $out estimate.rpt]
report_cell_usage > [file join $out cells.rpt]
report_design_area > [file join $out area.rpt]
