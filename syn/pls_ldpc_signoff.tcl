# Sign-off figures of the routed block, run after extraction in the final report step.

set report [open $::env(REPORTS_DIR)/pls_signoff.rpt w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]

  # RESET
  # The port's path to the reset register is timed in every stage, so it is reported apart
  # from the register's fan-out, which would otherwise hide behind it if it were left untimed.
  foreach check {max min} {
    set port_paths [find_timing_paths -from [get_ports rst_n] -to [get_cells rst_n_reg*] \
      -path_delay $check -corner $corner]
    set fanout_paths [find_timing_paths -from [get_cells rst_n_reg*] -path_delay $check \
      -corner $corner]
    foreach {part paths} [list port $port_paths fanout $fanout_paths] {
      set slack untimed
      foreach path $paths {
        set path_slack [$path slack]
        if {$slack eq "untimed" || $path_slack < $worst} {
          set worst $path_slack
          set slack [sta::format_time $worst 1]
        }
      }
      puts $report [format "reset %s %s %s %s" $part $check $corner $slack]
    }
  }

  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/pls_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/pls_hold_$corner.rpt
}

# ROUTED NETS
# A net with one pin or with only supply pins needs no wire.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $report "nets $signal_nets routed $routed_nets"

# CELLS AND AREA
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"
            && [$master getType] ne "ENDCAP" && [$master getType] ne "CORE_SPACER"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
puts $report [format "cells %d area %.1f" $cells $cell_area]
puts $report [format "macros %d area %.1f" $macros $macro_area]
set width [expr {double([$die dx]) / $dbu}]
set height [expr {double([$die dy]) / $dbu}]
puts $report [format "die %.1f %.1f" $width $height]
close $report
