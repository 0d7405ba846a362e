# Elaboration check of one shipped build

yosys -import

set root $::env(BAL_ROOT)
set out $::env(BAL_ELAB_OUT)
set build $::env(BAL_ELAB_BUILD)

# Modules that repeat in one shape per build, each with the parameters that
# tell the shapes apart. The RAM wrappers, rotators and FIFOs come in
# several shapes with different port widths, which a blackbox cannot take,
# so they are read in place.
set repeated {
  bal_cnp {NM}
  bal_ecn {T BUBBLE_ROWS BUBBLE_COLS}
  bal_vnp {NM}
  bal_llr_gen {NM SYMS}
  fakeram7_64x25 {}
  fakeram7_64x28 {}
  fakeregfile_32x46 {}
  fakeregfile_64x64 {}
  fakeregfile_128x64 {}
}

# Read the whole file list, macro models included
set sources {}
set stream [open $root/rtl/bal.f r]
foreach line [split [read $stream] "\n"] {
  set path [string trim [regsub {#.*} $line ""]]
  if { $path != "" } {
    lappend sources $root/$path
  }
}
close $stream

set blackbox_args {}
foreach {module keys} $repeated {
  lappend blackbox_args --blackboxed-module $module
}

# Fail on latches, combinational loops and undriven or multiply driven nets
proc elab_check {} {
  hierarchy -check
  yosys proc
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
}

# Read one module and every module below it, the repeated ones as blackboxes
proc elab_read {name top params} {
  upvar blackbox_args blackbox_args sources sources
  puts "elab: $name"
  design -reset
  set parameter_args {}
  foreach {key value} $params {
    lappend parameter_args -G $key=$value
  }
  read_slang --keep-hierarchy --top $top {*}$parameter_args {*}$blackbox_args {*}$sources
  elab_check
}

# List the shapes of the repeated modules held in the design read last
proc elab_shapes {} {
  upvar repeated repeated out out
  set shapes {}
  foreach {module keys} $repeated {
    tee -q -o $out/cells.txt select -list t:$module
    set stream [open $out/cells.txt r]
    set cells [split [string trim [read $stream]] "\n"]
    close $stream
    foreach cell $cells {
      if { $cell == "" } {
        continue
      }
      set parts [split $cell /]
      set params {}
      foreach key $keys {
        lappend params $key [rtlil::get_param -uint [lindex $parts 0] [lindex $parts 1] $key]
      }
      dict set shapes [concat $module $params] 1
    }
  }
  return [dict keys $shapes]
}

# Read the top, then each shape of the repeated modules once
elab_read "bal_top BUILD=$build" bal_top [list BUILD bal_pkg::BUILD_$build]
set pending [elab_shapes]
set done {}
while { [llength $pending] > 0 } {
  set shape [lindex $pending 0]
  set pending [lrange $pending 1 end]
  if { [lsearch -exact $done $shape] >= 0 } {
    continue
  }
  lappend done $shape
  elab_read $shape [lindex $shape 0] [lrange $shape 1 end]
  set pending [concat $pending [elab_shapes]]
}
puts "elab: BUILD=$build clean, [llength $done] shapes of repeated modules"
