# Timing of one synthesized unit at the slow and fast corners

set unit $::env(UNIT)
set report_dir $::env(REPORT_DIR)

# Read the corners
define_corners slow fast
foreach lib $::env(SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(FAST_LIBS) {
  read_liberty -corner fast $lib
}

# Read the timing models of the large units below this one
foreach model $::env(MODELS) {
  read_liberty -corner slow $model/slow.lib
  read_liberty -corner fast $model/fast.lib
}

# Read the unit and the units below it
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design $unit
read_sdc $::env(SDC_FILE)

# Check that every port meets flops of its own clock only
# A port on one clock may reach the other clock's flops only at the first
# flop of a two-flop synchronizer (meta_reg of mcq_sync2). Every other path
# between the clocks falls under the crossing bound of the constraints, so a
# port in that path group is on the wrong clock. The search gives the worst
# path to each endpoint alone, so it is repeated without the inputs already
# found. It runs before the reset nets are cut below, and the reset pins,
# which the constraints cut, are checked by make elab instead.
if {[llength [get_clocks *]] > 1} {
  set crossing [list "path delay"]
  set inputs [dict create]
  foreach port [all_inputs -no_clocks] {
    dict set inputs [get_full_name $port] $port
  }
  set wrong_clock {}
  set found 1
  while {$found} {
    set found 0
    foreach path [find_timing_paths -from [dict values $inputs] -path_group $crossing \
      -path_delay max -group_path_count 1000000] {
      set name [get_full_name [get_property $path startpoint]]
      set flop [get_full_name [get_property $path endpoint]]
      if {![string match {*.meta_reg*} $flop] && [dict exists $inputs $name]} {
        lappend wrong_clock "input $name reaches $flop"
        dict unset inputs $name
        set found 1
      }
    }
  }
  foreach path [find_timing_paths -to [all_outputs] -path_group $crossing \
    -path_delay max -group_path_count 1000000] {
    lappend wrong_clock "output [get_full_name [get_property $path endpoint]] is driven from\
      [get_full_name [get_property $path startpoint]]"
  }
  if {[llength $wrong_clock] > 0} {
    puts "$unit: ports that meet flops of the other clock, [llength $wrong_clock]:"
    puts [join $wrong_clock "\n"]
    exit 1
  }
  puts "$unit: every port meets flops of its own clock or a synchronizer only"
}

# Leave out the reset nets
# Before placement the resets are single unbuffered nets that reach every
# flop, so their paths are not timed until placement has buffered them.
set reset_ports [get_ports -quiet {rst core_rst link_rst link_core_rst core_rst_n link_rst_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
set reset_nets [get_nets -quiet {core_rst link_rst link_core_rst}]
if {[llength $reset_nets] > 0} {
  set_false_path -through $reset_nets
}

# Check the port delays
# The constraints are written back as OpenSTA holds them, and every port
# other than a clock must have a minimum and a maximum delay on both edges.
set sdc_copy $report_dir/$unit.sdc
write_sdc -no_timestamp $sdc_copy
set delays [dict create]
set sdc_file [open $sdc_copy r]
foreach line [split [read $sdc_file] "\n"] {
  if {![regexp {^set_(input|output)_delay .*\[get_ports \{([^\}]*)\}\]} $line -> direction names]} {
    continue
  }
  set edges {rise fall}
  foreach edge {rise fall} {
    if {[string first " -$edge " $line] >= 0} {
      set edges $edge
    }
  }
  set checks {min max}
  foreach check {min max} {
    if {[string first " -$check " $line] >= 0} {
      set checks $check
    }
  }
  foreach name $names {
    foreach edge $edges {
      foreach check $checks {
        dict set delays "$direction $name" "$edge $check" 1
      }
    }
  }
}
close $sdc_file

set clock_names {}
foreach port [get_ports -quiet {core_clk clk link_clk}] {
  lappend clock_names [get_full_name $port]
}
set checked 0
set missing {}
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {[lsearch -exact $clock_names $name] >= 0} {
      continue
    }
    incr checked
    set key "$direction $name"
    if {![dict exists $delays $key] || [dict size [dict get $delays $key]] != 4} {
      lappend missing $name
    }
  }
}
if {[llength $missing] > 0} {
  puts "$unit: [llength $missing] of $checked ports lack a minimum or maximum delay: [lrange $missing 0 19]"
  exit 1
}
puts "$unit: $checked ports, each with a minimum and a maximum delay"

# Report the worst slack per corner and path group
# Paths between the clocks fall in the group of the maximum delay exception,
# which is named crossing in the summary.
set groups {}
foreach clock [get_clocks *] {
  lappend groups [get_name $clock] [get_name $clock]
}
if {[llength [get_clocks *]] > 1} {
  lappend groups [list "path delay"] crossing
}

set summary_lines {}
foreach corner {slow fast} {
  foreach {group name} $groups {
    foreach check {max min} {
      set worst ""
      foreach path [find_timing_paths -path_group $group -scenes $corner \
        -path_delay $check -group_path_count 1] {
        set worst [get_property $path slack]
      }
      set failing [llength [find_timing_paths -path_group $group -scenes $corner \
        -path_delay $check -group_path_count 1000000 -slack_max 0]]
      if {$worst == ""} {
        set worst "none"
      }
      puts "$unit $corner $name [expr {$check == "max" ? "setup" : "hold"}]: worst slack $worst ps, $failing failing endpoints"
      lappend summary_lines "$unit $corner $name $check $worst $failing"
    }
  }
}

# Report the worst setup paths at the slow corner
foreach {group name} $groups {
  report_checks -path_group $group -scenes slow -path_delay max \
    -group_path_count 5 -format full_clock_expanded -fields {fanout cap slew}
}

# Write the timing models of this unit for its parents
if {$::env(WRITE_MODEL)} {
  puts "$unit: writing timing models"
  file mkdir $report_dir/$unit
  foreach corner {slow fast} {
    write_timing_model -scene $corner -library_name ${unit}_$corner \
      -cell_name $unit $report_dir/$unit/$corner.lib
  }
}

# Write the summary last, so that it stands for a complete run
set summary [open $report_dir/$unit.summary w]
puts $summary [join $summary_lines "\n"]
close $summary
