# ============================================================================
# kx_uc_pnr_report.tcl : Unit layout figures and sign-off conditions
# ============================================================================

package require json

fconfigure stdout -buffering line

set results  $::env(RESULTS_DIR)
set reports  $::env(REPORTS_DIR)
set logs     $::env(LOG_DIR)
set unit     $::env(DESIGN_NAME)
set stage    $::env(KX_UC_REPORT_STAGE)
set params   $::env(VERILOG_TOP_PARAMS)
set macro    fakeram7_64x256
set ways     8

# Units above this count are past what the flow lays out whole in hours
set cell_limit 40000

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
  puts [format "  %-24s %s" $name $value]
}

proc param {name} {
  if {![dict exists $::params $name]} {
    error "VERILOG_TOP_PARAMS of $::unit has no $name"
  }
  return [dict get $::params $name]
}

proc log2 {value} {
  return [expr {int(round(log($value) / log(2)))}]
}

# ----------------------------------------------------------------------------
# Size checks in the synthesized netlist
# ----------------------------------------------------------------------------
# Each parameter is checked on a port width or a flop count that it alone
# sets in its unit.
proc port_width {text name} {
  if {[regexp "\n  (?:input|output) \\\[(\\d+):(\\d+)\\\] $name;" $text -> msb lsb]} {
    return [expr {$msb - $lsb + 1}]
  }
  if {[regexp "\n  (?:input|output) $name;" $text]} {
    return 1
  }
  error "port $name not found in the netlist of $::unit"
}

proc flop_count {text register} {
  return [llength [lsort -unique [regexp -all -inline \
    "\\\\$register\\\[\\d+\\\](?:\\\[\\d+\\\])?\\\$_\[A-Z0-9_\]*DFF" $text]]]
}

proc expect {what seen wanted} {
  figure $what $seen
  if {$seen != $wanted} {
    fail "$what is $seen, the layout size needs $wanted"
  }
}

proc check_size {} {
  global unit ways macro
  set text [read_text $::results/1_2_yosys.v]

  switch -- $unit {
    kx_uc_tag {
      expect "cmp_set bits" [port_width $text cmp_set] [log2 [param SETS]]
      expect "valid_reg flops" [flop_count $text valid_reg] [expr {[param SETS] * $ways}]
    }
    kx_uc_lookup {
      expect "cmp_set bits" [port_width $text cmp_set] [log2 [param SETS]]
      expect "rsp_free bits" [port_width $text rsp_free] [expr {[log2 [param RSP_DEPTH]] + 1}]
    }
    kx_uc_rsp {
      expect "push_set bits" [port_width $text push_set] [log2 [param SETS]]
      expect "entry_valid_reg flops" [flop_count $text entry_valid_reg] [param RSP_DEPTH]
    }
    kx_uc_fill {
      expect "queue_set bits" [port_width $text queue_set] [log2 [param SETS]]
      expect "line_valid_reg flops" [flop_count $text line_valid_reg] [param FILL_LINES]
      expect "hdr_valid_reg flops" [flop_count $text hdr_valid_reg] [param FILL_RUNS]
    }
    kx_uc_install {
      expect "queue_set bits" [port_width $text queue_set] [log2 [param SETS]]
    }
    kx_uc_ram {
      expect "ram_addr bits" [port_width $text ram_addr] [log2 [param DEPTH]]
      expect "ram_wdata bits" [port_width $text ram_wdata] [param WIDTH]
      expect "$macro macros" [regexp -all "\n  $macro " $text] 2
    }
    kx_uc_inval -
    kx_uc_regs {
      figure "Size parameters" "none"
    }
    default {
      error "no size check for $unit"
    }
  }

  # The first cell total of the statistics is that of the flat unit.
  set stat [read_text $::reports/synth_stat.txt]
  if {![regexp -line {^\s+(\d+)\s+\S+\s+cells$} $stat -> cells]} {
    error "no cell total in $::reports/synth_stat.txt"
  }
  figure "Synthesized cells" $cells
  if {$cells > $::cell_limit} {
    fail "$cells cells after synthesis, over $::cell_limit"
  }
}

# ----------------------------------------------------------------------------
# Cells, macros and area without tap, end-cap and fill cells
# ----------------------------------------------------------------------------
proc um2 {dbu_area} {
  set micron [[ord::get_db_tech] getDbUnitsPerMicron]
  return [expr {double($dbu_area) / $micron / $micron}]
}

proc um {dbu} {
  return [expr {double($dbu) / [[ord::get_db_tech] getDbUnitsPerMicron]}]
}

proc physical_only {master} {
  return [expr {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}}]
}

proc area_figures {} {
  set block [ord::get_db_block]
  set cells 0
  set cell_area 0.0
  set macros {}
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [um2 [expr {double([$master getWidth]) * [$master getHeight]}]]
    if {[$master isBlock]} {
      lappend macros $inst
      set macro_area [expr {$macro_area + $area}]
    } elseif {![physical_only $master]} {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
  }
  set die [$block getDieArea]
  set core [$block getCoreArea]
  set core_area [um2 [expr {double([$core dx]) * [$core dy]}]]

  figure "Cells" "$cells (tap, end-cap and fill cells left out)"
  figure "Cell area" [format "%.1f um2" $cell_area]
  figure "Macros" [format "%d, %.1f um2" [llength $macros] $macro_area]
  figure "Die" [format "%.2f x %.2f um" [um [$die dx]] [um [$die dy]]]
  figure "Utilization" [format "%.1f%% of the core, macros included" \
    [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
  return $macros
}

# Every macro is placed inside the core, and no two macros overlap.
proc check_macros {macros} {
  set core [[ord::get_db_block] getCoreArea]
  foreach inst $macros {
    set box [$inst getBBox]
    if {[$inst getPlacementStatus] ni {PLACED FIRM LOCKED COVER}} {
      fail "macro [$inst getName] is not placed"
    }
    if {[$box xMin] < [$core xMin] || [$box yMin] < [$core yMin] ||
        [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax]} {
      fail "macro [$inst getName] lies outside the core"
    }
    figure "Macro [$inst getName]" [format "at %.2f %.2f um, %s" \
      [um [$box xMin]] [um [$box yMin]] [$inst getOrient]]
  }
  for {set i 0} {$i < [llength $macros]} {incr i} {
    for {set j [expr {$i + 1}]} {$j < [llength $macros]} {incr j} {
      set a [[lindex $macros $i] getBBox]
      set b [[lindex $macros $j] getBBox]
      if {[$a xMin] < [$b xMax] && [$b xMin] < [$a xMax] &&
          [$a yMin] < [$b yMax] && [$b yMin] < [$a yMax]} {
        fail "macros [[lindex $macros $i] getName] and [[lindex $macros $j] getName] overlap"
      }
    }
  }
}

# ----------------------------------------------------------------------------
# Router violations
# ----------------------------------------------------------------------------
# The router writes an empty report when it leaves no violation, so the count
# is also compared with its own metric to catch a changed format.
proc route_violations {} {
  set report $::reports/5_route_drc.rpt
  set count [regexp -all -line {^\s*violation type:} [read_text $report]]
  set metrics [json::json2dict [read_text $::logs/5_2_route.json]]
  set key detailedroute__route__drc_errors
  if {![dict exists $metrics $key]} {
    error "$key missing from $::logs/5_2_route.json"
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
  set routed 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr count
    } else {
      incr routed
    }
  }
  figure "Routed nets" $routed
  return $count
}

# ----------------------------------------------------------------------------
# Worst slack per corner
# ----------------------------------------------------------------------------
proc worst_slack {corner delay} {
  set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no $delay path at corner $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

proc slack_figures {check} {
  foreach corner $::env(CORNERS) {
    set setup [worst_slack $corner max]
    set hold  [worst_slack $corner min]
    figure "Setup slack $corner" [format "%.1f ps" $setup]
    figure "Hold slack $corner" [format "%.1f ps" $hold]
    if {$check && $setup < 0} {
      fail "setup slack $setup ps at $corner"
    }
    if {$check && $hold < 0} {
      fail "hold slack $hold ps at $corner"
    }
  }
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
proc report {} {
  global results stage

  check_size
  switch -- $stage {
    size {
      return
    }
    place {
      # Global placement only, so the slack is an estimate before any repair
      # and the clock is ideal. It is shown and not checked.
      source $::env(SCRIPTS_DIR)/load.tcl
      load_design 3_3_place_gp.odb 2_floorplan.sdc
      check_macros [area_figures]
      estimate_parasitics -placement
      puts "NOTE slack after global placement, estimated, not checked"
      slack_figures 0
    }
    final {
      need $results/6_final.odb
      need $results/6_final.sdc
      source $::env(SCRIPTS_DIR)/load.tcl
      load_design 6_final.odb 6_final.sdc
      set_propagated_clock [all_clocks]
      read_spef [need $results/6_final.spef]
      check_macros [area_figures]
      slack_figures 1

      set drc [route_violations]
      figure "Router violations" $drc
      if {$drc != 0} {
        fail "$drc router violations"
      }
      set unrouted [unrouted_nets]
      figure "Unrouted nets" $unrouted
      if {$unrouted != 0} {
        fail "$unrouted unrouted nets"
      }
    }
    default {
      error "unknown report stage $stage"
    }
  }
}

if {[catch {report} message]} {
  puts "FAIL $unit $stage report: $message"
  exit 1
}
foreach message $failures {
  puts "FAIL $unit $message"
}
if {[llength $failures] != 0} {
  exit 1
}
puts "PASS $unit $stage report"
exit 0
