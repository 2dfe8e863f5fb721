# ============================================================================
# kx_uc_ram_pins.tcl : kx_uc_ram pins on the edge that the macro pins face
# ============================================================================

# The macros stand against the right edge of the core with their pins
# facing left (kx_uc_macro_place.tcl). Left alone, the pin placer puts the
# ports on the nearer right edge, behind the macros, so every wire would
# have to cross a macro and come back to its pin edge. All ports go on the
# left edge instead, across open core from the macro pins.
set kx_uc_ram_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[$bterm getSigType] ni {POWER GROUND}} {
    lappend kx_uc_ram_pins [$bterm getName]
  }
}

if {[llength $kx_uc_ram_pins] == 0} {
  error "kx_uc_ram_pins.tcl: no signal pin found"
}

puts "kx_uc_ram_pins.tcl: [llength $kx_uc_ram_pins] pins on the left edge"
set_io_pin_constraint -region left:* -pin_names $kx_uc_ram_pins
