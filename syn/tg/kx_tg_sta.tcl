# ============================================================================
# kx_tg_sta.tcl : Kalix-TG setup timing of the synthesized netlist
# ============================================================================

proc env_or {name value} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $value
}

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------
# Line buffering keeps the report up to the point of a crash.
fconfigure stdout -buffering line

if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set"
}

set top     [env_or KX_TOP     kx_tg_top]
set netlist [env_or KX_NETLIST build/tg_synth/$top.v]
set sdc     [env_or KX_SDC     syn/tg/kx_tg_top.sdc]

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/fakeram7_256x32.lib \
  $lib_dir/fakeregfile_128x64.lib]

foreach file [concat $libs [list $netlist $sdc]] {
  if {![file readable $file]} {
    error "missing input $file"
  }
}

# The SIMPLE library has timing groups on output pins, which are harmless.
suppress_msg 1212

foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# ----------------------------------------------------------------------------
# Path groups
# ----------------------------------------------------------------------------
# Every unit is a start and an end class, named by its instance. A flop is
# named by its register, so CLK pins start a path and D pins end it. The tag
# RAMs (ram) and the record register files (rf) start at their clocks and end
# at their inputs. Each pair of classes is one group, and a pair without any
# path is listed as such.
set units {hist pred bank base meta update regs}

proc unit_prefix {unit} {
  if {$unit eq "bank"} {
    return "g_bank*.u_bank."
  }
  return "u_$unit."
}

set starts [list [list in {{inputs data}}]]
foreach unit $units {
  lappend starts [list $unit [list [list pin "[unit_prefix $unit]*/CLK"]]]
}
lappend starts [list ram {{pin g_bank*.u_bank.u_ram.*/clk}}]
lappend starts [list rf {{pin u_meta.*/rclk}}]

set ends {}
foreach unit $units {
  lappend ends [list $unit [list [list pin "[unit_prefix $unit]*/D"]]]
}
lappend ends [list ram {{pin g_bank*.u_bank.u_ram.*/*_in*}}]
lappend ends [list rf {{pin u_meta.*/*_in*}}]
lappend ends [list out {{outputs all}}]

set groups {}
foreach start $starts {
  lassign $start start_name start_terms
  foreach end $ends {
    lassign $end end_name end_terms
    lappend groups [list ${start_name}_${end_name} $start_terms $end_terms]
  }
}

proc resolve {terms} {
  set objects {}
  foreach term $terms {
    lassign $term kind pattern
    switch -- $kind {
      pin     { set found [get_pins -quiet $pattern] }
      port    { set found [get_ports -quiet $pattern] }
      inputs  { set found [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]] }
      outputs { set found [all_outputs] }
      default { error "unknown term kind $kind" }
    }
    if {[llength $found] == 0} {
      error "pattern $kind $pattern matches nothing"
    }
    set objects [concat $objects $found]
  }
  return $objects
}

# Gate levels are the cell outputs after the startpoint.
proc path_levels {path_end} {
  set levels 0
  set points [get_property $path_end points]
  foreach point [lrange $points 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![$pin is_top_level_port]} {
      incr levels
    }
  }
  return $levels
}

# Path ends are freed by the next search, so the line is built at once.
proc summary {name path_end} {
  set start   [get_full_name [get_property $path_end startpoint]]
  set end     [get_full_name [get_property $path_end endpoint]]
  set slack   [get_property $path_end slack]
  set arrival [get_property [lindex [get_property $path_end points] end] arrival]
  set levels  [path_levels $path_end]
  return [format "SUMMARY %-16s slack %7.1f  arrival %7.1f  levels %3d  start %s  end %s" \
    $name $slack $arrival $levels $start $end]
}

# ----------------------------------------------------------------------------
# Constraint checks
# ----------------------------------------------------------------------------
sta::with_output_to_variable setup_issues \
  check_setup -verbose -no_clock -unconstrained_endpoints -loops \
  -generated_clocks
if {[string trim $setup_issues] ne ""} {
  puts $setup_issues
  error "check_setup reported problems"
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
set fields {slew cap fanout}

set worst [find_timing_paths -path_delay max -group_path_count 1]
if {[llength $worst] == 0} {
  error "no constrained setup path"
}
set worst_slack [get_property [lindex $worst 0] slack]
set summaries [list [summary worst [lindex $worst 0]]]
puts "\n==== worst setup path"
report_checks -path_delay max -format full_clock_expanded -fields $fields \
  -digits 1
report_tns -digits 1

foreach group $groups {
  lassign $group name from_terms to_terms
  set from [resolve $from_terms]
  set to   [resolve $to_terms]
  set path_ends [find_timing_paths -from $from -to $to -path_delay max \
    -group_path_count 1]
  if {[llength $path_ends] == 0} {
    lappend summaries [format "SUMMARY %-16s no path" $name]
    continue
  }
  lappend summaries [summary $name [lindex $path_ends 0]]
  puts "\n==== group $name"
  report_checks -from $from -to $to -path_delay max -fields $fields -digits 1
}

puts ""
puts [format "SUMMARY %-16s %d" cells [llength [get_cells *]]]
puts [format "SUMMARY %-16s %d" flops [llength [all_registers -cells]]]
foreach line $summaries {
  puts $line
}

# Negative slack fails the run after the report is complete.
if {$worst_slack < 0} {
  puts [format "SUMMARY %-16s FAIL (worst setup slack %.1f ps)" result $worst_slack]
  exit 2
}
puts [format "SUMMARY %-16s PASS" result]
