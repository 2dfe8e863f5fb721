# ============================================================================
# kx_uc_gl.tcl : Gate-level Kalix-UC top from the unit netlists
# ============================================================================

yosys -import

proc need_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
  return $::env($name)
}

proc need_file {file} {
  if {![file readable $file]} {
    error "missing input $file"
  }
  return $file
}

set out_dir   [need_env KX_UC_GL_OUT]
set params    [need_env KX_UC_GL_PARAMS]
set netlists  [need_env KX_UC_GL_NETLISTS]
set platform  [need_env FLOW_HOME]/platforms/asap7
set units     {tag lookup rsp fill install inval regs ram}

set lib_dir   $platform/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_lib $lib_dir/fakeram7_64x256.lib
set empty_v   $platform/verilog/stdcell/empty.v

foreach file [concat $cell_libs [list $macro_lib $empty_v] $netlists] {
  need_file $file
}
if {[llength $netlists] != [llength $units]} {
  error "[llength $netlists] unit netlists given, kx_uc_top has [llength $units] units"
}
file mkdir $out_dir

# ----------------------------------------------------------------------------
# Top wiring from the RTL
# ----------------------------------------------------------------------------
# kx_uc_top is elaborated at the layout size, and each unit instance is then
# pointed at the unit netlist of the same name. The elaborated units drop out.
set param_args {}
foreach param $params {
  lappend param_args -G $param
}
read_slang --keep-hierarchy --top kx_uc_top {*}$param_args -f rtl/uc/kx_uc.f

foreach unit $units {
  chtype -map "kx_uc_${unit}\$kx_uc_top.u_${unit}" kx_uc_$unit kx_uc_top
}
hierarchy -top kx_uc_top
yosys rename kx_uc_top kx_uc_top_gl

# Besides the units the top holds only the buffers of its assignments.
foreach unit $units {
  select -assert-count 1 kx_uc_top_gl/t:kx_uc_$unit
}
select -assert-none kx_uc_top_gl/c:* kx_uc_top_gl/t:kx_uc_* %d {kx_uc_top_gl/t:$buf} %d

select kx_uc_top_gl
write_verilog -noattr -selected $out_dir/kx_uc_top_gl.v
select -clear

# ----------------------------------------------------------------------------
# Unit netlists
# ----------------------------------------------------------------------------
# The cells are read with their Liberty functions, so the flat netlist below
# holds generic gates that Verilator reads. The macros stay black boxes, and
# the tap, end-cap and fill cells are empty modules.
foreach lib $cell_libs {
  read_liberty -ignore_miss_func $lib
}
read_liberty -lib $macro_lib
read_verilog $empty_v
foreach netlist $netlists {
  read_verilog $netlist
}

# A unit netlist of another size shows only as a warning about a resized
# port, which gl.mk turns into an error.
hierarchy -check -top kx_uc_top_gl

# The observation nets drive nothing in the top, so their logic would be
# removed as unused without the keep attribute.
setattr -set keep 1 kx_uc_top_gl/w:obs_*
flatten -noscopeinfo
opt_clean
check -assert
write_verilog -noattr $out_dir/kx_uc_top_gl_flat.v
