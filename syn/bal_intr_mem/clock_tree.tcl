# Intrinsic memory macro clock tree

# Build the macros' clock tree by hand before clock tree synthesis
# The flow's tree builder ended its H-tree with nets of 15 sinks over 45 um,
# several of them macro clock pins of 25 fF, and its macro clocks arrived
# 240 to 680 ps after the edge. Every input of a bank feeds that bank's
# macros only, so each input must be delayed by its own bank's clock
# latency. The tree is therefore a spine up the middle of the core with one
# tap per cluster row, and below it a buffer per half row, per bank cluster
# and per facing pair. The tree builder then adds the flip-flops, and sees
# the spine's first buffer as one more sink.
source [file join [file dirname [info script]] repair_hold.tcl]

proc bal_macro_clock_tree {} {
  set block [ord::get_db_block]
  set cell $::env(BAL_MACRO_CLOCK_CELL)
  foreach inst [$block getInsts] {
    if { [string match bal_macro_clock_* [$inst getName]] } {
      return
    }
  }

  # Group the macro clock pins by cluster and pair
  # A pair is two macros of one buffer and row, its clock pins facing each
  # other across the channel.
  set pairs [dict create]
  set flops [dict create]
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      if { [$inst findITerm CLK] ne "NULL" } {
        set bank top
        regexp {g_bank\\?\[(\d+)\\?\]} [$inst getName] -> bank
        dict lappend flops $bank [$inst getName]/CLK
      }
      continue
    }
    regexp {g_buffer\\?\[(\d+)\\?\]\.g_bank\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\]} [$inst getName] -> buffer bank row
    set iterm [$inst findITerm clk]
    set box [$iterm getBBox]
    dict lappend pairs "$bank [expr { $buffer * 3 + $row }]" [list [$inst getName]/clk [$box xCenter] [$box yCenter]]
  }

  # Place a leaf buffer between the clock pins of each pair
  set banks [dict create]
  dict for {key pins} $pairs {
    lassign $key bank pair
    set names {}
    set x 0
    set y 0
    foreach pin $pins {
      lappend names [lindex $pin 0]
      set x [expr { $x + [lindex $pin 1] / double([llength $pins]) }]
      set y [expr { $y + [lindex $pin 2] / double([llength $pins]) }]
    }
    set input [bal_clock_buffer bal_macro_clock_leaf_${bank}_$pair $names $x $y]
    dict lappend banks $bank [list $input $x $y]
  }

  # Drive the leaves of each cluster from its middle
  set halves [dict create]
  set core [$block getCoreArea]
  set middle [expr { ([$core xMin] + [$core xMax]) / 2 }]
  dict for {bank leaves} $banks {
    set x [lindex [lindex $leaves 0] 1]
    set ys [lsort -real [lmap leaf $leaves { lindex $leaf 2 }]]
    set y [expr { ([lindex $ys 0] + [lindex $ys end]) / 2 }]
    set loads [concat [lmap leaf $leaves { lindex $leaf 0 }] [dict get $flops $bank]]
    set input [bal_clock_buffer bal_macro_clock_bank_$bank $loads $x $y]
    set row [expr { $bank / $::env(BAL_CLUSTER_COLUMNS) }]
    set side [expr { $x < $middle ? 0 : 1 }]
    dict lappend halves "$row $side" [list $input $x $y]
  }

  # Drive each half row from the middle of its clusters
  set rows [dict create]
  dict for {key clusters} $halves {
    lassign $key row side
    set xs [lsort -real [lmap cluster $clusters { lindex $cluster 1 }]]
    set x [expr { ([lindex $xs 0] + [lindex $xs end]) / 2 }]
    set y [lindex [lindex $clusters 0] 2]
    set input [bal_clock_buffer bal_macro_clock_half_${row}_$side [lmap cluster $clusters { lindex $cluster 0 }] $x $y]
    dict lappend rows $row [list $input $x $y]
  }

  # Chain the spine from the top row down to the clock pin
  # Each spine buffer drives its row's two halves and the spine above it.
  set above [dict get $flops top]
  foreach row [lsort -integer -decreasing [dict keys $rows]] {
    set halves_of_row [dict get $rows $row]
    set y [lindex [lindex $halves_of_row 0] 2]
    set above [list [bal_clock_buffer bal_macro_clock_spine_$row [concat [lmap half $halves_of_row { lindex $half 0 }] $above] $middle $y]]
  }
  puts "macro clock tree: [dict size $pairs] leaves, [dict size $banks] clusters, [dict size $rows] spine taps"
}

# Insert one buffer of the tree between clk and the given pins
# The tool may add a number to the buffer's name, so its input pin is found
# from the new net of the first load and returned.
proc bal_clock_buffer { name pins x y } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set loads [lmap pin $pins { get_pins $pin }]
  insert_buffer -buffer_cell $::env(BAL_MACRO_CLOCK_CELL) -net clk -load_pins $loads \
    -location [list [expr { double($x) / $dbu }] [expr { double($y) / $dbu }]] \
    -buffer_name $name -net_name ${name}_net
  set first [lindex $pins 0]
  set slash [string last / $first]
  set iterm [[$block findInst [string range $first 0 [expr { $slash - 1 }]]] findITerm [string range $first [expr { $slash + 1 }] end]]
  set buffer [[[$iterm getNet] getFirstOutput] getInst]
  return [$buffer getName]/A
}

# Time the hand-built tree from here on
# The tree builder finds every net of the tree already buffered, leaves the
# clock ideal and builds nothing, so the repair after it would see the
# ideal latency of 135 ps.
detailed_placement
bal_macro_clock_tree
detailed_placement
set_propagated_clock [get_clocks clk]
