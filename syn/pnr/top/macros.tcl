# BLOCK PLACEMENT
# Every block is placed here from its size, so the macro placer finds none left to place. Left to
# itself it had not placed the 26 blocks when the run was stopped. The engines ring the scheduler
# in the lower left, the register file, the time base, the code generator and the aiding intake
# stand in a column beside them, and the loop and the bit synchronizer in the right column. The
# front ends take the row above, and the snapshot, the search, the attitude unit and the record
# writer the top row. The space the blocks leave is shared out evenly between the channels.

# The flow may source this file inside a procedure, and the procedures below read these.
global lmk_block lmk_dbu lmk_core lmk_core_x lmk_core_y lmk_core_w lmk_core_h lmk_site lmk_site_w
global lmk_site_h lmk_ring_gap lmk_blocks lmk_placed

set lmk_block [ord::get_db_block]
set lmk_dbu [$lmk_block getDbUnitsPerMicron]
set lmk_core [$lmk_block getCoreArea]
set lmk_core_x [$lmk_core xMin]
set lmk_core_y [$lmk_core yMin]
set lmk_core_w [expr {[$lmk_core xMax] - $lmk_core_x}]
set lmk_core_h [expr {[$lmk_core yMax] - $lmk_core_y}]
set lmk_site [[lindex [$lmk_block getRows] 0] getSite]
set lmk_site_w [$lmk_site getWidth]
set lmk_site_h [$lmk_site getHeight]

# Channels inside the engine ring
set lmk_ring_gap [expr {200 * $lmk_dbu}]

# BLOCKS BY MASTER
set lmk_blocks [dict create]
set lmk_placed 0
foreach inst [$lmk_block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [string match RM_IHPSG13_* [$master getName]]} {
    continue
  }
  dict lappend lmk_blocks [$master getName] $inst
}

proc block_index {inst} {
  if {[regexp {\[([0-9]+)\\?\]} [$inst getName] -> index]} {
    return $index
  }
  return 0
}

proc blocks_of {name} {
  if {![dict exists $::lmk_blocks $name]} {
    error "macros.tcl: the netlist has no block $name"
  }
  set insts [dict get $::lmk_blocks $name]
  return [lsort -command {apply {{a b} {expr {[block_index $a] - [block_index $b]}}}} $insts]
}

proc block_w {inst} { return [[$inst getMaster] getWidth] }
proc block_h {inst} { return [[$inst getMaster] getHeight] }

proc place_block {inst x y} {
  set sx [expr {$::lmk_core_x + round(double($x - $::lmk_core_x) / $::lmk_site_w) * $::lmk_site_w}]
  set sy [expr {$::lmk_core_y + round(double($y - $::lmk_core_y) / $::lmk_site_h) * $::lmk_site_h}]
  $inst setOrient R0
  $inst setLocation $sx $sy
  $inst setPlacementStatus FIRM
  incr ::lmk_placed
}

proc max_of {values} {
  set most 0
  foreach value $values {
    set most [expr {max($most, $value)}]
  }
  return $most
}

proc sum_of {values} {
  set total 0
  foreach value $values {
    incr total $value
  }
  return $total
}

# A row of blocks spread over the whole core width at height y
proc place_row {insts y} {
  set widths [lmap inst $insts {block_w $inst}]
  set gap [expr {($::lmk_core_w - [sum_of $widths]) / ([llength $insts] + 1)}]
  if {$gap < 0} {
    error "macros.tcl: a row of [llength $insts] blocks is wider than the core"
  }
  set x [expr {$::lmk_core_x + $gap}]
  foreach inst $insts {
    place_block $inst $x $y
    set x [expr {$x + [block_w $inst] + $gap}]
  }
}

set engines [blocks_of lmk_corr]
set sched [lindex [blocks_of lmk_sched] 0]
set small [list [lindex [blocks_of lmk_csr] 0] [lindex [blocks_of lmk_tbase] 0] \
  [lindex [blocks_of lmk_cgen] 0] [lindex [blocks_of lmk_aid] 0]]
set right [list [lindex [blocks_of lmk_loop] 0] [lindex [blocks_of lmk_bsync] 0]]
set front_ends [blocks_of lmk_dfe]
set top_row [list [lindex [blocks_of lmk_snap] 0] [lindex [blocks_of lmk_acq] 0] \
  [lindex [blocks_of lmk_att] 0] [lindex [blocks_of lmk_rec] 0]]
if {[llength $engines] != 12} {
  error "macros.tcl: the ring takes 12 engines, the netlist has [llength $engines]"
}

# SIZES
set engine [lindex $engines 0]
set ring_w [expr {2 * [block_w $engine] + [block_w $sched] + 2 * $lmk_ring_gap}]
set ring_h [expr {2 * [block_h $engine] + [block_h $sched] + 2 * $lmk_ring_gap}]
set small_w [max_of [lmap inst $small {block_w $inst}]]
set right_w [max_of [lmap inst $right {block_w $inst}]]
set front_h [max_of [lmap inst $front_ends {block_h $inst}]]
set top_h [max_of [lmap inst $top_row {block_h $inst}]]
set right_h [sum_of [lmap inst $right {block_h $inst}]]
set small_h [sum_of [lmap inst $small {block_h $inst}]]
set lower_h [max_of [list $ring_h [expr {$right_h + $lmk_ring_gap}] \
  [expr {$small_h + 2 * $lmk_ring_gap}]]]

set gap_x [expr {($lmk_core_w - $ring_w - $small_w - $right_w) / 4}]
set gap_y [expr {($lmk_core_h - $lower_h - $front_h - $top_h) / 4}]
puts [format "macros.tcl: channels of %.1f um across and %.1f um up" \
  [expr {double($gap_x) / $lmk_dbu}] [expr {double($gap_y) / $lmk_dbu}]]
if {$gap_x < $lmk_ring_gap || $gap_y < $lmk_ring_gap} {
  error "macros.tcl: the core is too small for the blocks with [expr {$lmk_ring_gap / $lmk_dbu}] um channels"
}

# ENGINE RING
# Four engines below the scheduler, four above, and two on each side of it.
set ring_x [expr {$lmk_core_x + $gap_x}]
set ring_y [expr {$lmk_core_y + $gap_y}]
set engine_w [block_w $engine]
set engine_h [block_h $engine]
set step_x [expr {($ring_w - $engine_w) / 3}]
set sched_x [expr {$ring_x + $engine_w + $lmk_ring_gap}]
set sched_y [expr {$ring_y + $engine_h + $lmk_ring_gap}]
place_block $sched $sched_x $sched_y
for {set i 0} {$i < 4} {incr i} {
  place_block [lindex $engines $i] [expr {$ring_x + $i * $step_x}] $ring_y
  place_block [lindex $engines [expr {4 + $i}]] [expr {$ring_x + $i * $step_x}] \
    [expr {$ring_y + $ring_h - $engine_h}]
}
set side_y [list $sched_y [expr {$sched_y + [block_h $sched] - $engine_h}]]
foreach i {8 9} y $side_y {
  place_block [lindex $engines $i] $ring_x $y
}
foreach i {10 11} y $side_y {
  place_block [lindex $engines $i] [expr {$ring_x + $ring_w - $engine_w}] $y
}

# SMALL AND RIGHT COLUMNS
proc place_column {insts x y0 height} {
  set heights [lmap inst $insts {block_h $inst}]
  set gap [expr {($height - [sum_of $heights]) / max(1, [llength $insts] - 1)}]
  set y $y0
  foreach inst $insts {
    place_block $inst $x $y
    set y [expr {$y + [block_h $inst] + $gap}]
  }
}
set small_x [expr {$ring_x + $ring_w + $gap_x}]
set right_x [expr {$small_x + $small_w + $gap_x}]
place_column $small $small_x $ring_y $lower_h
place_column $right $right_x $ring_y $lower_h

# UPPER ROWS
set front_y [expr {$ring_y + $lower_h + $gap_y}]
place_row $front_ends $front_y
place_row $top_row [expr {$front_y + $front_h + $gap_y}]

set expected [expr {[sum_of [lmap name [dict keys $lmk_blocks] {llength [dict get $lmk_blocks $name]}]]}]
if {$lmk_placed != $expected} {
  error "macros.tcl: placed $lmk_placed of $expected blocks"
}
puts "macros.tcl: placed $lmk_placed blocks"
