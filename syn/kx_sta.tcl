# ============================================================================
# kx_sta.tcl : Kalix-LP setup timing of the synthesized netlist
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

set top     [env_or KX_TOP     kx_top]
set netlist [env_or KX_NETLIST build/synth/$top.v]
set sdc     [env_or KX_SDC     syn/kx_top.sdc]

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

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
# Each side is a list of {pin pattern} or {port pattern} terms. A flop is
# named by its register, so CLK pins start a group and D pins end it. The
# training recurrence runs from the T2 registers and from the table's write
# copies (wq_*_reg) back into the table. The T2 registers sit in u_stage of
# kx_train and the write copies drive the wq_* ports, and a flop can take
# the name of either net, so the patterns cover both.
set count_flops {pin u_spec.spec_reg*/D}
set p2_flops    {{pin u_pred.p2_*/CLK} {pin u_pred.fwd_*/CLK}}
set groups [list \
  [list p2_count    $p2_flops                        [list $count_flops]] \
  [list p2_rsp      $p2_flops                        {{port m_rsp_*}}] \
  [list main_rsp    {{port s_main_*}}                {{port m_rsp_*}}] \
  [list main_count  {{port s_main_*}}                [list $count_flops]] \
  [list t2_table    {{pin u_train.*t2_*/CLK}}        {{pin u_table.*/D}}] \
  [list t2_spec     {{pin u_train.*t2_*/CLK}}        {{pin u_spec.*/D}}] \
  [list t2_pred     {{pin u_train.*t2_*/CLK}}        {{pin u_pred.p2_*/D}}] \
  [list t2_train    {{pin u_train.*t2_*/CLK}}        {{pin u_train.*t2_*/D}}] \
  [list wq_table    {{pin u_table.wq_*/CLK}}         {{pin u_table.*/D}}] \
  [list wq_spec     {{pin u_table.wq_*/CLK}}         {{pin u_spec.*/D}}] \
  [list wq_rsp      {{pin u_table.wq_*/CLK}}         {{port m_rsp_*}}] \
  [list retire      {{port s_cmt_*}}                 {{pin u_spec.*/D}}] \
  [list log_tail    {{pin u_spec.gen_log*/CLK}}      {{pin u_spec.gen_log*tail_reg*/D}}] \
  [list rewind_read {{pin u_spec.gen_log*/CLK}}      {{pin u_spec.u_rewind.*/D}}] \
  [list rewind      {{pin u_spec.u_rewind.*/CLK}}    [list $count_flops]] \
  [list lookup      {{pin u_pred.p1_*/CLK}}          {{pin u_pred.p2_*/D}}] \
  [list flush_table {{port s_flush_*}}               {{pin u_table.*/D}}] \
  [list flush_spec  {{port s_flush_*}}               {{pin u_spec.*/D}}]]

proc resolve {terms} {
  set objects {}
  foreach term $terms {
    lassign $term kind pattern
    switch -- $kind {
      pin     { set found [get_pins -quiet $pattern] }
      port    { set found [get_ports -quiet $pattern] }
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
  return [format "SUMMARY %-12s slack %7.1f  arrival %7.1f  levels %3d  start %s  end %s" \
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
    error "group $name has no path"
  }
  lappend summaries [summary $name [lindex $path_ends 0]]
  puts "\n==== group $name"
  report_checks -from $from -to $to -path_delay max -fields $fields -digits 1
}

puts ""
puts [format "SUMMARY %-12s %d" cells [llength [get_cells *]]]
puts [format "SUMMARY %-12s %d" flops [llength [all_registers -cells]]]
foreach line $summaries {
  puts $line
}

# Negative slack fails the run after the report is complete.
if {$worst_slack < 0} {
  puts [format "SUMMARY %-12s FAIL (worst setup slack %.1f ps)" result $worst_slack]
  exit 2
}
puts [format "SUMMARY %-12s PASS" result]
