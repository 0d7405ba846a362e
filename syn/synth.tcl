# Hierarchical synthesis of bal_top

yosys -import

set root $::env(BAL_ROOT)
set out $::env(BAL_SYNTH_OUT)
set top $::env(BAL_SYNTH_TOP)
set params $::env(BAL_SYNTH_PARAMS)
set units $::env(BAL_SYNTH_BLACKBOXES)
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
file mkdir $out

# Unpack the slow-corner standard cells
set cell_libs {}
foreach name {AO INVBUF OA SIMPLE SEQ} {
  set source [lindex [glob $lib_dir/asap7sc7p5t_${name}_RVT_SS_nldm_*.lib*] 0]
  set target $out/[file rootname [file tail $source]].lib
  if { [file extension $source] == ".gz" } {
    exec gzip -dc $source > $target
  } else {
    file copy -force $source $target
  }
  lappend cell_libs $target
}
set seq_lib [lindex $cell_libs end]

# Read the RAM macros as blackboxes
set macros {fakeram7_64x25 fakeram7_64x28 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}
foreach macro $macros {
  read_liberty -lib $lib_dir/$macro.lib
}

# Read the RTL file list without the simulation models
set sources {}
set stream [open $root/rtl/bal.f r]
foreach line [split [read $stream] "\n"] {
  set path [string trim [regsub {#.*} $line ""]]
  if { $path != "" && ![string match rtl/macros/* $path] } {
    lappend sources $root/$path
  }
}
close $stream
set parameter_args {}
foreach {key value} $params {
  lappend parameter_args -G $key=$value
}
set blackbox_args {}
foreach module [concat $macros $units] {
  lappend blackbox_args --blackboxed-module $module
}
read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top $top \
  {*}$parameter_args {*}$blackbox_args {*}$sources
setattr -unset init

# Map the unit, keeping its submodules
hierarchy -check -top $top
synth -top $top -run :fine
opt -fast -full
memory_map
opt -full
techmap
opt -fast
dfflibmap -liberty $seq_lib
set abc_args {}
foreach lib $cell_libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args -D 2780 -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
opt_clean -purge
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Report cells and area per module
set stat_args {}
foreach lib $cell_libs {
  lappend stat_args -liberty $lib
}
foreach macro $macros {
  lappend stat_args -liberty $lib_dir/$macro.lib
}
tee -q -o $out/stat.json stat -json {*}$stat_args -top $top
tee -o $out/stat.txt stat {*}$stat_args -top $top
write_verilog -noattr $out/$top.v
