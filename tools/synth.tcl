# =============================================================================
# synth.tcl : gatesyn run of one module at the slow corner
# =============================================================================
# Words: TOP FILE_LIST SDC OUT_DIR EFFORT THREADS LIBERTY...

lassign $argv top file_list sdc_file out_dir effort threads
set liberty_files [lrange $argv 6 end]

if {[llength $liberty_files] == 0} {
  puts stderr "synth.tcl: no Liberty files given"
  exit 1
}

# -----------------------------------------------------------------------------
# Libraries and sources
# -----------------------------------------------------------------------------
set_thread_count $threads

foreach liberty $liberty_files {
  read_liberty $liberty
}

set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_channel

# SYN_PARAMS holds NAME=VALUE words for the top module, for a unit laid out at
# a reduced size.
set parameter_options {}
if {[info exists ::env(SYN_PARAMS)]} {
  foreach parameter $::env(SYN_PARAMS) {
    lappend parameter_options -parameter $parameter
  }
}

read_rtl -top $top -define IPK_RAM_MACROS {*}$parameter_options $sources
set_reset_inputs i_rst_n
set_design_rules -same_polarity -no_loops

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
read_sdc $sdc_file
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  synthesize -effort $effort -stages $::env(SYN_STAGES)
} else {
  synthesize -effort $effort
}

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
report_results                        > $out_dir/$top.results
report_estimate -path_count 4         > $out_dir/$top.estimate
report_checks -path_count 20          > $out_dir/$top.paths
report_checks -path_count 200 -format end > $out_dir/$top.ends
report_cell_usage                     > $out_dir/$top.stat
report_memories                       > $out_dir/$top.memories
write_netlist $out_dir/$top.v
