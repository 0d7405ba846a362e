# Synthesis of one unit

yosys -import

set root $::env(BAL_ROOT)
set out $::env(BAL_SYNTH_OUT)
set top $::env(BAL_SYNTH_TOP)
set params $::env(BAL_SYNTH_PARAMS)
set units $::env(BAL_SYNTH_BLACKBOXES)
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
file mkdir $out

# Take the clock period and the output load from the layout constraints
set stream [open $root/syn/constraint.sdc r]
set sdc [read $stream]
close $stream
regexp {set clock_period ([0-9.]+)} $sdc -> clock_period
regexp {set output_load ([0-9.]+)} $sdc -> output_load

# Take the slow-corner cells and the macros from the list that timing reads
set cell_libs [lsearch -all -inline -not $::env(BAL_SYNTH_LIBS) */fake*]
set seq_lib [lsearch -inline $cell_libs *SEQ*]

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
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --keep-hierarchy {*}$blackbox_args {*}$sources]
read_slang --top $top {*}$parameter_args {*}$slang_args
setattr -unset init

# Give every shape of a held unit its own blackbox, named after its shape
# A blackbox takes the port widths of one instance, so hierarchy would resize
# the ports of every instance of another shape and cut or leave undriven
# their upper bits. The cells are selected by their parameters, compared as
# integers because a bit parameter such as BACK is one bit wide.
set shaped {
  bal_ecn {BUBBLE_ROWS BUBBLE_COLS}
  bal_ram_1r1w {WIDTH DEPTH}
  bal_ram_sp {WIDTH DEPTH}
  bal_rotate {LANES WIDTH BACK}
}
set shape_list {}
foreach {module keys} $shaped {
  if { [lsearch -exact $units $module] < 0 } {
    continue
  }
  tee -q -o $out/cells.txt select -list t:$module
  set stream [open $out/cells.txt r]
  set cells [split [string trim [read $stream]] "\n"]
  close $stream
  foreach cell $cells {
    if { $cell == "" } {
      continue
    }
    set parts [split $cell /]
    set values {}
    set selection [list t:$module]
    foreach key $keys {
      set value [rtlil::get_param -uint [lindex $parts 0] [lindex $parts 1] $key]
      lappend values $value
      lappend selection r:$key>=$value %i r:$key<=$value %i
    }
    set name ${module}_[join $values x]
    if { [lsearch -exact $shape_list $name] < 0 } {
      lappend shape_list $name
      set shape_params($name) [list $module $keys $values]
      chtype -set $name {*}$selection
    }
  }
  delete =$module
}
foreach name $shape_list {
  lassign $shape_params($name) module keys values
  tee -q -o $out/cells.txt dump t:$name
  set stream [open $out/cells.txt r]
  set parameters {}
  foreach {match parameter} [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $stream]] {
    lappend parameters $parameter
  }
  close $stream
  foreach parameter [lsort -unique $parameters] {
    setparam -unset $parameter t:$name
  }
}
design -save unit
foreach name $shape_list {
  lassign $shape_params($name) module keys values
  design -reset
  foreach macro $macros {
    read_liberty -lib $lib_dir/$macro.lib
  }
  set shape_args {}
  foreach key $keys value $values {
    lappend shape_args -G $key=$value
  }
  read_slang --top $module {*}$shape_args {*}$slang_args
  yosys rename $module $name
  blackbox $name
  design -save shape
  design -load unit
  design -copy-from shape =$name
  design -save unit
}

# Dissolve the LLR generator's merge levels into their stages
# Kept apart, the merge modules cannot see the constant bits and adders of
# the join logic that feeds them, and the lane maps larger and slower.
flatten t:bal_llr_merge*

# Map the unit, keeping its submodules
hierarchy -check -top $top
synth -top $top -run :fine
opt -fast -full
memory_map
opt -full
techmap
opt -fast
dfflibmap -liberty $seq_lib
set constraint [open $out/abc.constr w]
puts $constraint "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraint "set_load $output_load"
close $constraint
set abc_args [list -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $out/abc.constr -D $clock_period]
foreach lib $cell_libs {
  lappend abc_args -liberty $lib
}
abc {*}$abc_args -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
splitnets
opt_clean -purge
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Name the cells after their nets, so that timing reports name registers
autoname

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
