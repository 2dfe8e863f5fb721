# ============================================================================
# kx_tg_elab.tcl : Elaboration checks of kx_tg_top
# ============================================================================

yosys -import

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
# KX_TG_MACRO=1 reads the build with the macros. They are black boxes from
# their Liberty files, whose pins match the LEF. The platform's Verilog model
# of the register file has other pin names, so it is not read.
set macro_build [expr {[info exists ::env(KX_TG_MACRO)] && $::env(KX_TG_MACRO)}]

if {$macro_build} {
  if {![info exists ::env(FLOW_HOME)]} {
    error "FLOW_HOME is not set"
  }
  set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  set macros [list $lib_dir/fakeram7_256x32.lib $lib_dir/fakeregfile_128x64.lib]
  foreach file $macros {
    if {![file readable $file]} {
      error "missing input $file"
    }
  }
  read_liberty -lib {*}$macros
  read_slang -D KX_TG_MACRO -f rtl/tg/kx_tg.f --top kx_tg_top
} else {
  read_slang -f rtl/tg/kx_tg.f --top kx_tg_top
}

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
hierarchy -check -top kx_tg_top
yosys proc
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
