# Timing and wiring of one routed unit

set unit $::env(UNIT)
set results $::env(RESULTS)
set figures_file $::env(FIGURES)

# Read the corners
# The flow's final report gives the worst slack over both corners, so the
# slow and fast corners are timed again here, one at a time.
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}

# Read the routed unit with its extracted wires
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
foreach corner {WC BC} {
  read_spef -corner $corner $results/6_final.spef
}

set figures {}

# Find the worst slack and the failing endpoints per corner and check
foreach corner {WC BC} {
  foreach check {max min} {
    set name [expr {$check == "max" ? "setup" : "hold"}]
    set worst "none"
    foreach path [find_timing_paths -scenes $corner -path_delay $check \
      -group_path_count 1 -sort_by_slack] {
      set slack [get_property $path slack]
      if {$worst == "none" || $slack < $worst} {
        set worst $slack
      }
    }
    set failing [llength [find_timing_paths -scenes $corner -path_delay $check \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
    puts "$unit $corner $name: worst slack $worst ps, $failing failing endpoints"
    lappend figures "$name $corner $worst $failing"
  }
}

# Report the worst paths of every corner and check
foreach corner {WC BC} {
  foreach check {max min} {
    puts "\n$unit, corner $corner, [expr {$check == "max" ? "setup" : "hold"}]"
    report_checks -scenes $corner -path_delay $check -group_path_count 3 \
      -format full_clock_expanded -fields {fanout cap slew}
  }
}

# Report the paths from the reset ports at every corner and check
# Placement has buffered the reset nets, so each reset port must have timed
# setup and hold paths, on the clock of the flops it resets.
foreach port [get_ports -quiet {rst core_rst link_rst link_core_rst}] {
  set name [get_full_name $port]
  foreach corner {WC BC} {
    foreach check {max min} {
      set worst "none"
      foreach path [find_timing_paths -from $port -scenes $corner -path_delay $check \
        -group_path_count 1] {
        set worst [get_property $path slack]
      }
      set kind [expr {$check == "max" ? "setup" : "hold"}]
      puts "$unit $corner $name $kind: worst slack $worst ps"
      if {$worst == "none"} {
        puts "$unit: no timed $kind path from $name at corner $corner"
        exit 1
      }
    }
  }
}

# Count the signal nets that have pins to join but no wire
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "$unit: net [$net getName] has no wire"
    }
  } else {
    incr routed
  }
}
puts "$unit: $routed nets routed, $unrouted nets with no wire"
lappend figures "routed $routed" "unrouted $unrouted"

# Write the figures last, so that the file stands for a complete run
set output [open $figures_file w]
puts $output [join $figures "\n"]
close $output
