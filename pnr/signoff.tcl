# =============================================================================
# signoff.tcl : sign-off figures of a routed unit
# =============================================================================

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]

proc signoff_line {channel key args} {
  puts $channel [join [concat $key $args] " "]
}

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------
# Taps, fillers and decaps are left out of the cell count.
set block [ord::get_db_block]
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} {
    incr macro_count
  } elseif {$type ni {CORE_WELLTAP CORE_SPACER} && ![string match ENDCAP* $type]} {
    incr cell_count
  }
}

signoff_line $signoff unit $::env(DESIGN_NAME)
signoff_line $signoff cells $cell_count
signoff_line $signoff macros $macro_count

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
# Slack is given in picoseconds, the unit of the libraries.
foreach scene [sta::scenes] {
  set corner [$scene name]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  signoff_line $signoff setup $corner [format %.1f $setup]
  signoff_line $signoff hold $corner [format %.1f $hold]
}

signoff_line $signoff setup_violations [sta::endpoint_violation_count max]
signoff_line $signoff hold_violations [sta::endpoint_violation_count min]
signoff_line $signoff slew_violations [sta::max_slew_violation_count]
signoff_line $signoff capacitance_violations [sta::max_capacitance_violation_count]
signoff_line $signoff fanout_violations [sta::max_fanout_violation_count]

# -----------------------------------------------------------------------------
# Port constraints
# -----------------------------------------------------------------------------
# Every warning line of the check names one port or pin without a minimum or
# maximum delay, or an untimed endpoint.
set setup_check_file [file join $::env(REPORTS_DIR) 6_check_setup.rpt]
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints > $setup_check_file
set check_channel [open $setup_check_file r]
set unconstrained 0
foreach line [split [read $check_channel] "\n"] {
  if {[string trim $line] ne ""} {
    incr unconstrained
  }
}
close $check_channel
signoff_line $signoff check_setup_lines $unconstrained

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_line $signoff unrouted_nets $unrouted

# The router leaves its violations under the marker category DRC. A layout
# without that category is reported as -1, which fails the summary.
set markers -1
foreach category [$block getMarkerCategories] {
  if {[$category getName] eq "DRC"} {
    set markers [$category getMarkerCount]
  }
}
signoff_line $signoff drc_markers $markers

close $signoff
