# Sign-off figures of one routed layout unit, run by the flow's run target
#
# Writes one line of figures to PNR_SUMMARY and ends it with PASS or with FAIL
# and the reasons. A missing result file or metric is a failure, never a zero.

set summary_file $::env(PNR_SUMMARY)
set unit $::env(WKL_UNIT)
set failures {}

proc fail {reason} {
  lappend ::failures $reason
}

proc write_summary {line} {
  set handle [open $::summary_file w]
  puts $handle $line
  close $handle
  puts $line
}

# Route metrics
# The router's DRC count comes from its metrics file, and its report file must
# exist too (it is empty when the route is clean).
set route_metrics [file join $::env(LOG_DIR) 5_2_route.json]
set drc_report [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
set drc_count ""
if {[file exists $route_metrics]} {
  package require json
  set handle [open $route_metrics r]
  set metrics [json::json2dict [read $handle]]
  close $handle
  if {[dict exists $metrics detailedroute__route__drc_errors]} {
    set drc_count [dict get $metrics detailedroute__route__drc_errors]
  }
}
if {![string is integer -strict $drc_count]} {
  fail "no router DRC count in $route_metrics"
  set drc_count "?"
} elseif {$drc_count > 0} {
  fail "$drc_count router DRC violations"
}
if {![file exists $drc_report]} {
  fail "router DRC report $drc_report missing"
}

# Final layout
foreach result {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists [file join $::env(RESULTS_DIR) $result]]} {
    write_summary "$unit FAIL: $result missing"
    exit 1
  }
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef [file join $::env(RESULTS_DIR) 6_final.spef]
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# Size
# Physical-only cells (taps, fillers, decaps) do not count as cells.
set physical_only [find_physical_only_masters]
set cell_count 0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set utilization [expr {100.0 * $cell_area / $core_area}]

# Unrouted nets
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$unrouted > 0} {
  fail "$unrouted unrouted nets"
}

# Slack at both corners
set slacks {}
foreach corner {WC BC} {
  foreach {check flag} {setup -max hold -min} {
    set slack [worst_slack $flag -corner $corner]
    if {![string is double -strict $slack]} {
      fail "no $check slack at $corner"
      set slack "?"
    } elseif {$slack < 0} {
      fail [format "%s slack %.1f ps at %s" $check $slack $corner]
    }
    dict set slacks $corner $check $slack
  }
}

proc slack_text {slacks corner check} {
  set slack [dict get $slacks $corner $check]
  if {[string is double -strict $slack]} {
    return [format "%.1f" $slack]
  }
  return $slack
}

set line [format "%s cells %d area %.1f um2 util %.1f%% setup WC %s BC %s hold WC %s BC %s ps drc %s unrouted %d" \
  $unit $cell_count $cell_area $utilization \
  [slack_text $slacks WC setup] [slack_text $slacks BC setup] \
  [slack_text $slacks WC hold] [slack_text $slacks BC hold] \
  $drc_count $unrouted]
if {[llength $failures] == 0} {
  write_summary "$line PASS"
} else {
  write_summary "$line FAIL: [join $failures {, }]"
}
