# ============================================================================
# kx_tg_synth.tcl : Kalix-TG synthesis to ASAP7 RVT slow corner
# ============================================================================

yosys -import

proc env_or {name value} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $value
}

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------
if {![info exists ::env(FLOW_HOME)]} {
  error "FLOW_HOME is not set"
}

set top       [env_or KX_TOP      kx_tg_top]
set file_list [env_or KX_FILELIST rtl/tg/kx_tg.f]
set out_dir   [env_or KX_OUT      build/tg_synth]

# Top parameter overrides as NAME=VALUE words, empty at full size
set top_params [env_or KX_TOP_PARAMS ""]

# Keeps every instance of the top as its own module, so stat can count cells
# per unit. Cross-unit optimization is lost, so this netlist is not timed.
set keep_units [env_or KX_KEEP_UNITS 0]

set platform  $::env(FLOW_HOME)/platforms/asap7
set lib_dir   $platform/lib/NLDM
set libs      [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set dff_lib   $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Tag RAM and record register file macros, read as black boxes
set macro_libs [list \
  $lib_dir/fakeram7_256x32.lib \
  $lib_dir/fakeregfile_128x64.lib]
set latch_map $platform/yoSys/cells_latch_R.v
set lcu_map   $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

# One resynthesis pass ahead of mapping and sizing, the same script as the
# Kalix-LP synthesis.
set abc_script "+&get -n;&st;&syn2;&nf;&put;buffer -c;topo;stime -c;upsize -c;dnsize -c"

foreach file [concat $libs $macro_libs [list $latch_map $lcu_map $file_list]] {
  if {![file readable $file]} {
    error "missing input $file"
  }
}

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

# Same exclusions as the platform config
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

file mkdir $out_dir
if {$keep_units} {
  set tag ${top}_units
} else {
  set tag $top
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_liberty -overwrite -setattr liberty_cell -lib {*}$macro_libs
set param_args {}
foreach param $top_params {
  lappend param_args -G $param
}
read_slang -D SYNTHESIS -D KX_TG_MACRO --ignore-assertions --keep-hierarchy \
  --top $top {*}$param_args -f $file_list
setattr -unset init
hierarchy -check -top $top

if {$keep_units} {
  set unit_file $out_dir/${tag}_list.txt
  tee -q -o $unit_file select -list-mod $top/c:* %M
  set fid [open $unit_file r]
  set units {}
  foreach line [split [string trim [read $fid]] "\n"] {
    lappend units [lindex $line end]
  }
  close $fid
  if {[llength $units] == 0} {
    error "no unit instances under $top"
  }
  foreach unit $units {
    setattr -mod -set keep_hierarchy 1 $unit
  }
}

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------
# Address flops are not merged into inferred read ports, and every flop is
# named after its register, so the timing script finds them by pattern.
synth -top $top -flatten -noabc -nordff -extra-map $lcu_map
chformal -remove
delete t:\$print
renames -wire
opt -purge

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------
techmap -map $latch_map
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

set constr_file $out_dir/${tag}_abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# ABC writes its scratch files under TMPDIR and hangs when that path is long.
set ::env(TMPDIR) /tmp
abc -script $abc_script {*}$lib_args {*}$dont_use_args -constr $constr_file

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------
tee -o $out_dir/${tag}_check.txt check -mapped -assert
set stat_args $lib_args
foreach lib $macro_libs {
  lappend stat_args -liberty $lib
}
tee -o $out_dir/${tag}_stat.txt stat {*}$stat_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/${tag}.v
