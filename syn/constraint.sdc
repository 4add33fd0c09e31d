# Memmingen-CICQ timing constraints

# ASAP7 libraries are in picoseconds
set core_period 2222.2
set link_period 2560.0

# Port delays as a share of the period
set max_io_share 0.2
set min_io_share 0.05

# Ports on the link clock, the rest are on the core clock
# link_core_rst is the link-clock copy of the core reset that mcq_reset
# drives into the link halves of the ports and columns.
set link_port_patterns {link_rst link_core_rst link_rst_n s_axis_t* m_axis_t* m_credit_t*}

# Create the clocks
# Units that run on the core clock alone name its port clk.
create_clock -name core_clk -period $core_period [get_ports -quiet {core_clk clk}]

set link_clk_port [get_ports -quiet link_clk]
if {[llength $link_clk_port] > 0} {
  create_clock -name link_clk -period $link_period $link_clk_port
}

# Sort the ports by clock
set link_inputs {}
set link_outputs {}
foreach pattern $link_port_patterns {
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] == "input"} {
      lappend link_inputs $port
    } else {
      lappend link_outputs $port
    }
  }
}

set clock_ports [get_ports -quiet {core_clk clk link_clk}]
set core_inputs {}
foreach port [all_inputs] {
  if {[lsearch $link_inputs $port] < 0 && [lsearch $clock_ports $port] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[lsearch $link_outputs $port] < 0} {
    lappend core_outputs $port
  }
}

# Set the port delays
proc set_port_delays {clock period inputs outputs} {
  global max_io_share min_io_share
  set max_delay [expr {$period * $max_io_share}]
  set min_delay [expr {$period * $min_io_share}]
  if {[llength $inputs] > 0} {
    set_input_delay -max $max_delay -clock $clock $inputs
    set_input_delay -min $min_delay -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $max_delay -clock $clock $outputs
    set_output_delay -min $min_delay -clock $clock $outputs
  }
}

# Gang ports take the core share as well
# The signals between the four ports of a group (mcq_port m_gang_* and
# s_gang_*) and between its four columns (mcq_column m_gang_*, s_gang_*,
# m_set_clear and s_set_clear) leave the sending unit from a flop or one
# gate after it and reach flops of the neighbour through top-level wires
# only, so 20% of the period outside each unit holds them. The timing of
# mcq_top reads the column and the port as timing models and times these
# paths whole, flop to flop, which checks the share. The next gang state
# (mcq_cfg cfg_gang_next) is formed in the cycle of the switch pulse from
# mcq_contain and loads the copies of the state in mcq_top, so its path runs
# through two units. It takes the same share at each unit, and the timing of
# mcq_top times it whole as well.
set_port_delays core_clk $core_period $core_inputs $core_outputs
if {[llength $link_clk_port] > 0} {
  set_port_delays link_clk $link_period $link_inputs $link_outputs
}

# Bound the crossings between the clocks
# Every path between the two clocks ends in a two-flop synchronizer, either a
# Gray-coded pointer of an async FIFO or a reset synchronizer, or it is FIFO
# data that is held until its pointer has been synchronized. These paths have
# no clock relation, so the cycle checks are replaced by one core period of
# data path delay, which keeps the skew between pointer bits below one
# destination cycle. Hold is not checked across the crossing for the same
# reason.
if {[llength $link_clk_port] > 0} {
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks core_clk] -to [get_clocks link_clk]
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks link_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks link_clk]
  set_false_path -hold -from [get_clocks link_clk] -to [get_clocks core_clk]
}

# Leave the reset pins untimed
# core_rst_n and link_rst_n may fall at any time and reach nothing but the
# first flops of their two-flop synchronizers in mcq_reset, which make elab
# checks on the whole small build. Their port delays stay, so that every port
# has both, and only their paths into the synchronizers are cut.
set reset_pins [get_ports -quiet {core_rst_n link_rst_n}]
if {[llength $reset_pins] > 0} {
  set_false_path -from $reset_pins
}
