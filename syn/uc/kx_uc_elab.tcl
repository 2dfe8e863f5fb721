# ============================================================================
# kx_uc_elab.tcl : Elaboration checks of kx_uc_top
# ============================================================================

yosys -import

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
# KX_UC_MACRO=1 reads the build with the RAM macros, whose models are the
# platform's empty black boxes.
set macro_build [expr {[info exists ::env(KX_UC_MACRO)] && $::env(KX_UC_MACRO)}]

if {$macro_build} {
  if {![info exists ::env(FLOW_HOME)]} {
    error "FLOW_HOME is not set"
  }
  set macro_dir $::env(FLOW_HOME)/platforms/asap7/verilog
  set macros [list $macro_dir/fakeram7_256x256.sv $macro_dir/fakeram7_64x256.sv]
  foreach file $macros {
    if {![file readable $file]} {
      error "missing input $file"
    }
  }
  read_slang -D KX_UC_RAM_MACRO -f rtl/uc/kx_uc.f {*}$macros --top kx_uc_top
} else {
  read_slang -f rtl/uc/kx_uc.f --top kx_uc_top
}

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
hierarchy -check -top kx_uc_top
yosys proc
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
