# ============================================================================
# kx_pins.tcl : Kalix-LP pin grouping, sourced before the flow places pins
# ============================================================================

# The main predictor's late inputs and the response outputs share 20% of the
# period (kx_top.sdc), so they sit side by side on one edge and the override
# select between them is placed beside its pins.
set kx_late_patterns {s_main_dir* s_main_conf* m_rsp_*}
set kx_late_pins {}

foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  foreach pattern $kx_late_patterns {
    if {[string match $pattern $name]} {
      lappend kx_late_pins $name
      break
    }
  }
}

if {[llength $kx_late_pins] == 0} {
  error "kx_pins.tcl: no pin matches $kx_late_patterns"
}

puts "kx_pins.tcl: [llength $kx_late_pins] late pins grouped on the left edge"
set_io_pin_constraint -group -order -region left:* -pin_names $kx_late_pins
