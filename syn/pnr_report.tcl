# ============================================================================
# pnr_report.tcl : Layout figures and sign-off conditions
# ============================================================================

package require json

fconfigure stdout -buffering line

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set logs    $::env(LOG_DIR)
set ways    4

set failures {}

proc fail {message} {
  lappend ::failures $message
}

proc need {file} {
  if {![file readable $file]} {
    error "missing $file"
  }
  return $file
}

proc read_text {file} {
  set channel [open [need $file] r]
  set text [read $channel]
  close $channel
  return $text
}

proc figure {name value} {
  puts [format "%-26s %s" $name $value]
}

# ----------------------------------------------------------------------------
# Layout size in the synthesized netlist
# ----------------------------------------------------------------------------
# Each size parameter is checked on something it alone sets: the FTQ pointer
# width on the ports, the entry valid flops of the table and the dead flops
# of the first log.
proc check_size {netlist params} {
  global ways
  foreach name {SETS FTQ_DEPTH LOG_DEPTH} {
    if {![dict exists $params $name]} {
      error "VERILOG_TOP_PARAMS has no $name"
    }
  }
  set text [read_text $netlist]

  if {![regexp {input \[(\d+):0\] s_req_ftq;} $text -> msb]} {
    error "s_req_ftq not found in $netlist"
  }
  set ftq_depth [dict get $params FTQ_DEPTH]
  set ftq_width [expr {int(ceil(log($ftq_depth) / log(2))) + 1}]
  if {$msb + 1 != $ftq_width} {
    fail "s_req_ftq is [expr {$msb + 1}] bits, FTQ_DEPTH $ftq_depth needs $ftq_width"
  }

  set valid [llength [lsort -unique [regexp -all -inline \
    {\\u_table\.valid_reg\[\d+\]\[\d+\]\$} $text]]]
  set entries [expr {[dict get $params SETS] * $ways}]
  if {$valid != $entries} {
    fail "$valid entry valid flops, SETS [dict get $params SETS] needs $entries"
  }

  set dead [llength [lsort -unique [regexp -all -inline \
    {\\u_spec\.gen_log\[0\]\.u_log\.dead_reg\[\d+\]\$} $text]]]
  if {$dead != [dict get $params LOG_DEPTH]} {
    fail "$dead log dead flops, LOG_DEPTH [dict get $params LOG_DEPTH] needs the same"
  }
  figure "Size" "SETS [dict get $params SETS], FTQ_DEPTH $ftq_depth, LOG_DEPTH $dead,\
 $valid entries"
}

# ----------------------------------------------------------------------------
# Cells and area without tap, end-cap and fill cells
# ----------------------------------------------------------------------------
proc logic_cells {} {
  set block [ord::get_db_block]
  set micron [[ord::get_db_tech] getDbUnitsPerMicron]
  set count 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
      continue
    }
    incr count
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  }
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]
  return [list $count $area [expr {$area / $core_area}]]
}

# ----------------------------------------------------------------------------
# Router violations
# ----------------------------------------------------------------------------
# The router writes an empty report when it leaves no violation, so the count
# is also compared with the router's own metric to catch a changed format.
proc route_violations {report metrics_file} {
  set count [regexp -all -line {^\s*violation type:} [read_text $report]]
  set metrics [json::json2dict [read_text $metrics_file]]
  set key detailedroute__route__drc_errors
  if {![dict exists $metrics $key]} {
    error "$key missing from $metrics_file"
  }
  if {[dict get $metrics $key] != $count} {
    error "$count violations in $report, $key is [dict get $metrics $key]"
  }
  return $count
}

# ----------------------------------------------------------------------------
# Unrouted nets in the final database
# ----------------------------------------------------------------------------
proc unrouted_nets {} {
  set count 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
      incr count
    }
  }
  return $count
}

# ----------------------------------------------------------------------------
# Worst path per corner with the extracted parasitics
# ----------------------------------------------------------------------------
# The next path search frees the path objects of this one, so the slack and
# end points are read here and returned as a list.
proc worst_path {corner delay args} {
  set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 {*}$args]
  if {[llength $paths] == 0} {
    error "no $delay path $args at corner $corner"
  }
  set path [lindex $paths 0]
  return [list [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

proc path_text {path} {
  lassign $path slack start end
  return [format "%.1f ps (%s to %s)" $slack $start $end]
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
proc report {} {
  global results reports logs

  set params $::env(VERILOG_TOP_PARAMS)
  check_size $results/1_2_yosys.v $params
  if {[info exists ::env(KX_REPORT_SIZE_ONLY)] && $::env(KX_REPORT_SIZE_ONLY)} {
    return
  }

  need $results/6_final.odb
  need $results/6_final.sdc
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef [need $results/6_final.spef]

  lassign [logic_cells] cells area util
  figure "Cells" "$cells (tap, end-cap and fill cells left out)"
  figure "Cell area" [format "%.1f um2" $area]
  figure "Utilization" [format "%.1f%%" [expr {100.0 * $util}]]

  # Port paths are also reported alone, because their hold check rests on
  # the -min delays of the SDC and a register path can hide them.
  foreach corner $::env(CORNERS) {
    set setup_path [worst_path $corner max]
    set hold_path  [worst_path $corner min]
    set setup      [lindex $setup_path 0]
    set hold       [lindex $hold_path 0]
    figure "Setup slack $corner" [path_text $setup_path]
    figure "Hold slack $corner" [path_text $hold_path]
    figure "Input hold slack $corner" [path_text [worst_path $corner min -from [all_inputs -no_clocks]]]
    figure "Output hold slack $corner" [path_text [worst_path $corner min -to [all_outputs]]]
    if {$setup < 0} {
      fail "setup slack $setup ps at $corner"
    }
    if {$hold < 0} {
      fail "hold slack $hold ps at $corner"
    }
  }

  set drc [route_violations $reports/5_route_drc.rpt $logs/5_2_route.json]
  figure "Router DRC violations" $drc
  if {$drc != 0} {
    fail "$drc router DRC violations"
  }

  set unrouted [unrouted_nets]
  figure "Unrouted nets" $unrouted
  if {$unrouted != 0} {
    fail "$unrouted unrouted nets"
  }
}

if {[catch {report} message]} {
  puts "FAIL pnr report: $message"
  exit 1
}
foreach message $failures {
  puts "FAIL $message"
}
if {[llength $failures] != 0} {
  exit 1
}
puts "PASS pnr report"
