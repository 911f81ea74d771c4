# Writes the figures that the layout report reads, after the final timing of the routed design.
set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set out [open $figures_file w]

# TIMING
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $out "## timing $corner"
  puts $out [format "setup_ws_ns %.4f" [expr {[sta::worst_slack_scene $scene max] * 1e9}]]
  puts $out [format "hold_ws_ns %.4f" [expr {[sta::worst_slack_scene $scene min] * 1e9}]]
  puts $out [format "setup_tns_ns %.4f" [expr {[sta::total_negative_slack_scene_cmd $scene max] * 1e9}]]
  puts $out [format "hold_tns_ns %.4f" [expr {[sta::total_negative_slack_scene_cmd $scene min] * 1e9}]]
}

# CONSTRAINTS
# The clock and the port delays as the final report timed them, read back from the timer's own
# copy of the constraints, so that a layout run against an eased SDC cannot pass. The smallest
# uncertainty of any kind (of the clock, between clocks or at a pin) stands for each check. A port
# counts a delay only against the clock of clk_i, at both edges, and a delay or uncertainty line
# that is not understood is counted, which the report refuses.
set constraints_file $::env(REPORTS_DIR)/6_constraints.sdc
write_sdc -digits 6 $constraints_file
set clock_name {}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
    if {[get_full_name $source] eq "clk_i"} {
      set clock_name [get_full_name $clock]
      set clock_period [expr {[$clock period] * 1e9}]
    }
  }
}

set uncertainty [dict create setup {} hold {}]
set port_delays [dict create]
set unparsed 0
# The file is written in the timer's own time unit.
set time_scale [expr {[sta::unit_scale time] * 1e9}]
set sdc [open $constraints_file r]
while {[gets $sdc line] >= 0} {
  set command [lindex [split [string trim $line]] 0]
  if {$command ni {set_clock_uncertainty set_input_delay set_output_delay}} {
    continue
  }
  set bare [regsub -all {\[[^\]]*\]} [regsub -all {\{[^\}]*\}} $line {}] { }]
  set words [regexp -all -inline {\S+} $bare]
  set flags [lsearch -all -inline -glob $words -*]
  set values [lsearch -all -inline -regexp $words {^-?[0-9.]+(e[-+]?[0-9]+)?$}]
  if {[llength $values] != 1 || ![string is double -strict [lindex $values 0]]} {
    incr unparsed
    continue
  }
  set value [expr {[lindex $values 0] * $time_scale}]

  if {$command eq "set_clock_uncertainty"} {
    foreach check {setup hold} {
      if {"-$check" in $flags || ("-setup" ni $flags && "-hold" ni $flags)} {
        set worst [dict get $uncertainty $check]
        if {$worst eq {} || $value < $worst} {
          dict set uncertainty $check $value
        }
      }
    }
    continue
  }

  if {![regexp {\[get_ports (?:\{([^\}]*)\}|([^\s\]\[]+))\]} $line -> braced_ports plain_ports]} {
    incr unparsed
    continue
  }
  if {![regexp {\-clock \[get_clocks (?:\{([^\}]*)\}|([^\s\]]+))\]} $line -> braced plain]
      || "$braced$plain" ne $clock_name} {
    continue
  }
  set kind [expr {$command eq "set_input_delay" ? "input" : "output"}]
  set delays {}
  foreach delay {max min} {
    if {"-$delay" in $flags || ("-max" ni $flags && "-min" ni $flags)} {
      foreach edge {rise fall} {
        if {"-$edge" in $flags || ("-rise" ni $flags && "-fall" ni $flags)} {
          lappend delays $delay$edge
        }
      }
    }
  }
  foreach port [regexp -all -inline {\S+} "$braced_ports$plain_ports"] {
    foreach delay $delays {
      dict set port_delays "$kind $port" $delay 1
    }
  }
}
close $sdc

puts $out "## constraints"
puts $out "clocks [llength [all_clocks]]"
if {$clock_name ne {}} {
  puts $out [format "clock_period_ns %.6f" $clock_period]
}
foreach check {setup hold} {
  set worst [dict get $uncertainty $check]
  puts $out [format "clock_uncertainty_${check}_ns %.6f" [expr {$worst eq {} ? 0.0 : $worst}]]
}
foreach {kind ports} [list input [all_inputs] output [all_outputs]] {
  set count 0
  set lacking [dict create max 0 min 0]
  foreach port $ports {
    set name [get_full_name $port]
    if {$kind eq "input" && $name in $clock_ports} {
      continue
    }
    incr count
    foreach delay {max min} {
      foreach edge {rise fall} {
        if {![dict exists $port_delays "$kind $name" $delay$edge]} {
          dict incr lacking $delay
          break
        }
      }
    }
  }
  puts $out "${kind}_ports $count"
  puts $out "${kind}s_without_max_delay [dict get $lacking max]"
  puts $out "${kind}s_without_min_delay [dict get $lacking min]"
}
puts $out "constraint_lines_unparsed $unparsed"

# RESET RELEASE
# A unit's rst_ni is the top's synchronized reset, so its paths from that port end in recovery and
# removal checks. The top's rst_ni enters the reset synchronizer, so the top's figures take every
# path that ends at a flop's reset pin. No path gives no figure, which the report refuses.
# The report of each corner holds the worst late and the worst early path from the port (from any
# start to the reset pins, for the top).
set reset_pins [all_registers -async_pins]
if {$::env(DESIGN_NAME) eq "lmk_top"} {
  set reset_paths [list -to $reset_pins]
} else {
  set reset_paths [list -from [get_ports rst_ni] -to $reset_pins]
}

# RESET PINS
# The set and reset pins that a net drives through cells other than registers and blocks, found
# from the netlist alone, so that the report can ask a check of each kind at every one of them. Pins
# held by a tie cell are never reached.
proc lmk_reached_reset_pins {start_nets reset_pins} {
  set reset_terms [dict create]
  foreach pin $reset_pins {
    dict set reset_terms [sta::sta_to_db_pin $pin] 1
  }
  set stops [dict create]
  foreach cell [all_registers -cells] {
    dict set stops [sta::sta_to_db_inst $cell] 1
  }
  set reached [dict create]
  set seen [dict create]
  set queue $start_nets
  for {set index 0} {$index < [llength $queue]} {incr index} {
    set net [lindex $queue $index]
    if {$net eq "NULL" || [dict exists $seen $net] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    dict set seen $net 1
    foreach iterm [$net getITerms] {
      if {![$iterm isInputSignal]} {
        continue
      }
      if {[dict exists $reset_terms $iterm]} {
        dict set reached $iterm 1
        continue
      }
      set inst [$iterm getInst]
      if {[dict exists $stops $inst] || [[$inst getMaster] isBlock]} {
        continue
      }
      foreach output [$inst getITerms] {
        if {[$output isOutputSignal]} {
          lappend queue [$output getNet]
        }
      }
    }
  }
  return [dict keys $reached]
}

# A unit must check recovery and removal at every pin that its rst_ni reaches. The top's port is
# a false path for setup, so the pins that it reaches (those of the reset synchronizer) take
# removal alone, and the pins that the synchronizer's registers reach take both.
set block [ord::get_db_block]
set reset_term [$block findBTerm rst_ni]
if {$reset_term eq "NULL"} {
  error "no rst_ni port"
}
set port_pins [lmk_reached_reset_pins [list [$reset_term getNet]] $reset_pins]
if {$::env(DESIGN_NAME) eq "lmk_top"} {
  set synchronizer_nets {}
  foreach iterm $port_pins {
    foreach output [[$iterm getInst] getITerms] {
      if {[$output isOutputSignal]} {
        lappend synchronizer_nets [$output getNet]
      }
    }
  }
  set recovery_pins [lmk_reached_reset_pins $synchronizer_nets $reset_pins]
  set removal_pins [lsort -unique [concat $recovery_pins $port_pins]]
} else {
  set recovery_pins $port_pins
  set removal_pins $port_pins
}

puts $out "## reset"
puts $out "recovery_removal_enabled $::sta_recovery_removal_checks_enabled"
puts $out "reset_pins [llength $reset_pins]"
puts $out "recovery_pins [llength $recovery_pins]"
puts $out "removal_pins [llength $removal_pins]"
foreach corner $::env(CORNERS) {
  puts $out "## reset $corner"
  foreach {check delay} {recovery max removal min} {
    set worst {}
    set ends [dict create]
    foreach end [find_timing_paths {*}$reset_paths -path_delay $delay -scenes $corner \
                   -group_path_count 1000000 -endpoint_path_count 1] {
      if {[$end check_role] ne $check} {
        continue
      }
      dict set ends [$end pin] 1
      if {$worst eq {} || [$end slack] < $worst} {
        set worst [$end slack]
      }
    }
    puts $out "${check}_paths [dict size $ends]"
    if {$worst ne {}} {
      puts $out [format "${check}_ws_ns %.4f" [expr {$worst * 1e9}]]
    }
  }
  report_checks {*}[lrange $reset_paths 0 1] -path_delay min_max -scenes $corner \
    > $::env(REPORTS_DIR)/6_reset_$corner.rpt
}

# SUPPLY
# Every shape of VDD and VSS must join the rest of its net. A unit is a block whose parent feeds
# each of its supply pins, so the router's options for a block (PNR_BLOCK_SUPPLY_OPTIONS) count a
# part with a pin as fed, while the top must join all of its grid. A check that stops with an
# error counts as a fault.
puts $out "## supply"
foreach net {VDD VSS} {
  set error_file $::env(REPORTS_DIR)/6_supply_$net.rpt
  file delete $error_file
  set options [list -net $net -error_file $error_file]
  if {$::env(DESIGN_NAME) ne "lmk_top"} {
    lappend options {*}$::env(PNR_BLOCK_SUPPLY_OPTIONS)
  }
  if {[catch {check_power_grid {*}$options} message]} {
    puts "supply check of $net failed: $message"
    puts $out "${net}_fault 1"
  } else {
    puts $out "${net}_fault 0"
  }
}

# SUPPLY PINS
# Every power and ground pin of every instance, macros included, must be on a supply net of its own
# kind, because the grid check above only follows the nets' own shapes. The pins that are not are
# listed in the report beside the figures.
set supply_terms [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {![dict exists $supply_terms $name]} {
    set terms {}
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] in {POWER GROUND}} {
        lappend terms [$mterm getName] [$mterm getSigType]
      }
    }
    dict set supply_terms $name $terms
  }
}
set supply_pins 0
set unjoined {}
foreach inst [$block getInsts] {
  foreach {term type} [dict get $supply_terms [[$inst getMaster] getName]] {
    incr supply_pins
    set net [[$inst findITerm $term] getNet]
    if {$net eq "NULL"} {
      lappend unjoined "[$inst getName]/$term $type none"
    } elseif {[$net getSigType] ne $type} {
      lappend unjoined "[$inst getName]/$term $type [$net getName]"
    }
  }
}
set unjoined_file [open $::env(REPORTS_DIR)/6_supply_pins.rpt w]
foreach line $unjoined {
  puts $unjoined_file $line
}
close $unjoined_file
puts $out "supply_pins $supply_pins"
puts $out "supply_pins_unjoined [llength $unjoined]"

# ANTENNAS
puts $out "## antenna"
puts $out "antenna_nets [check_antennas -report_file $::env(REPORTS_DIR)/6_antennas.rpt]"

# ROUTING
# A signal net with two pins or more and no wire is left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "## routing"
puts $out "unrouted_nets $unrouted"

# AREA
set dbu [expr {double([$block getDefUnits])}]
set die [$block getDieArea]
set core [$block getCoreArea]
set die_area [expr {[$die dx] / $dbu * [$die dy] / $dbu}]
set core_area [expr {[$core dx] / $dbu * [$core dy] / $dbu}]
set cell_area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE_SPACER" || [$master isFiller]} {
    continue
  }
  set cell_area [expr {$cell_area + [$master getWidth] / $dbu * [$master getHeight] / $dbu}]
}
puts $out "## area"
puts $out [format "die_um2 %.1f" $die_area]
puts $out [format "die_size_um %.2f %.2f" [expr {[$die dx] / $dbu}] [expr {[$die dy] / $dbu}]]
puts $out [format "core_um2 %.1f" $core_area]
puts $out [format "cell_um2 %.1f" $cell_area]
puts $out [format "utilization_percent %.2f" [expr {100.0 * $cell_area / $core_area}]]
puts $out "macros $macros"
close $out

# TOPMETAL1 OVER BLOCKS
# A block that routes on TopMetal1 (its abstract has pins or obstructions there) leaves that layer
# to itself, so no wire or stripe of the design around it may lie on TopMetal1 over the block. The
# proc returns the number of such blocks and the number of shapes that lie over one, vias left out.
proc lmk_layer_over_blocks {layer_name} {
  set block [ord::get_db_block]
  set layer [[ord::get_db_tech] findLayer $layer_name]
  set boxes {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
      continue
    }
    set uses 0
    foreach obstruction [$master getObstructions] {
      if {[$obstruction getTechLayer] eq $layer} {
        set uses 1
      }
    }
    foreach mterm [$master getMTerms] {
      foreach mpin [$mterm getMPins] {
        foreach geometry [$mpin getGeometry] {
          if {[$geometry getTechLayer] eq $layer} {
            set uses 1
          }
        }
      }
    }
    if {$uses} {
      set box [$inst getBBox]
      lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }
  set count 0
  if {[llength $boxes] == 0} {
    return [list 0 0]
  }
  set shape [odb::dbShape]
  set itr [odb::dbWireShapeItr]
  foreach net [$block getNets] {
    set rects {}
    foreach swire [$net getSWires] {
      foreach sbox [$swire getWires] {
        if {![$sbox isVia] && [$sbox getTechLayer] eq $layer} {
          lappend rects [list [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
        }
      }
    }
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      $itr begin $wire
      while {[$itr next $shape]} {
        if {![$shape isVia] && [$shape getTechLayer] eq $layer} {
          lappend rects [list [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]]
        }
      }
    }
    foreach rect $rects {
      lassign $rect x0 y0 x1 y1
      foreach box $boxes {
        lassign $box bx0 by0 bx1 by1
        if {$x0 < $bx1 && $x1 > $bx0 && $y0 < $by1 && $y1 > $by0} {
          incr count
        }
      }
    }
  }
  return [list [llength $boxes] $count]
}

lassign [lmk_layer_over_blocks TopMetal1] blocks over
set out [open $figures_file a]
puts $out "## layers"
puts $out "topmetal1_blocks $blocks"
puts $out "topmetal1_over_blocks $over"
close $out

# POWER
# Vectorless, at the default activity of the inputs.
foreach corner $::env(CORNERS) {
  report_power -scene $corner > $::env(REPORTS_DIR)/6_power_$corner.rpt
}
