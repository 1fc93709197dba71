# Times in ps, loads in fF, as in the ASAP7 libraries.

proc setting {name} {
  if {[info exists ::env($name)]} {
    return [string trim $::env($name)]
  }
  return ""
}

proc names {objects} {
  set result {}
  foreach object $objects {
    lappend result [get_full_name $object]
  }
  return $result
}

set core_clock_port [setting LAYOUT_CORE_CLOCK]
set reset_port [setting LAYOUT_RESET]
set xgmii_clock [setting LAYOUT_XGMII_CLOCK]
set switch_patterns [setting LAYOUT_SWITCH_PORTS]
if {$reset_port eq "none"} {
  set reset_port ""
}

# CLOCKS
set core_period 2778
set xgmii_period 6400

create_clock -name core_clk -period $core_period [get_ports $core_clock_port]
if {$xgmii_clock ne ""} {
  create_clock -name $xgmii_clock -period $xgmii_period [get_ports $xgmii_clock]
}

set_clock_uncertainty -setup 30 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# The port control and both MAC Merge units gate their own core clock, which is checked at
# the gate as in the switch's constraints.
set_clock_gating_check -setup 50 -hold 20 [get_clocks core_clk]

# Where the ports follow the tree, their delays count from the clock's arrival at one
# register of this layout, at each corner. Every block is clocked from the top's one tree,
# which is balanced to each block's own insertion delay, so a neighbour launches and
# captures when the clock reaches the registers here, within the tree's skew. Before the
# tree, and in synthesis, which is not given the setting, the clocks are ideal and the
# budgets are those of the other layouts.
set port_clock [list -clock core_clk]
if {[setting LAYOUT_PORTS_FOLLOW_TREE] ne ""} {
  set clock_pins [lsort [names [all_registers -clock core_clk -edge_triggered -clock_pins]]]
  lappend port_clock -reference_pin [get_pins [lindex $clock_pins 0]]
}
# PORT GROUPS
# Ports of the switch are named by the layout, the XGMII ports start with xgmii_, and every
# other port meets another unit or block on the core clock.
set clock_ports [list $core_clock_port]
if {$xgmii_clock ne ""} {
  lappend clock_ports $xgmii_clock
}
set switch_inputs {}
set switch_outputs {}
if {$switch_patterns ne ""} {
  set switch_inputs [get_ports -quiet -filter "direction == input" $switch_patterns]
  set switch_outputs [get_ports -quiet -filter "direction == output" $switch_patterns]
}
set xgmii_inputs {}
set xgmii_outputs {}
set time_inputs {}
if {$xgmii_clock ne ""} {
  set xgmii_inputs [get_ports -quiet -filter "direction == input" {xgmii_*}]
  set xgmii_inputs [lsearch -all -inline -not -exact [names $xgmii_inputs] $xgmii_clock]
  set xgmii_inputs [get_ports -quiet $xgmii_inputs]
  set xgmii_outputs [get_ports -quiet -filter "direction == output" {xgmii_*}]
  set time_inputs [get_ports -quiet -filter "direction == input" \
    {time_bus_mark[*] time_bus_mark_steps[*] time_bus_steps[*]}]
}

set fixed_ports [concat $clock_ports $reset_port [names $switch_inputs] \
  [names $switch_outputs] [names $xgmii_inputs] \
  [names $xgmii_outputs] [names $time_inputs]]
proc unit_ports {direction fixed} {
  set selected {}
  foreach port [get_ports -quiet -filter "direction == $direction" *] {
    set name [get_full_name $port]
    if {[lsearch -exact $fixed $name] < 0} {
      lappend selected $name
    }
  }
  return [get_ports -quiet $selected]
}
set unit_inputs [unit_ports input $fixed_ports]
set unit_outputs [unit_ports output $fixed_ports]

# PORT DELAYS
# Ports that meet another unit or block on the core clock share the period equally with
# it: 1,389 ps outside for its partner's logic and the wire between them. A path from a
# register of one layout to a register of the next then meets the core clock, but a path
# that runs straight through a layout from input to output has no time left.
set unit_max [expr {0.5 * $core_period}]
set unit_min 40
set_input_delay -max $unit_max {*}$port_clock $unit_inputs
set_input_delay -min $unit_min {*}$port_clock $unit_inputs
set_output_delay -max $unit_max {*}$port_clock $unit_outputs
set_output_delay -min -$unit_min {*}$port_clock $unit_outputs

# Ports of the switch keep the budgets of the top constraints. The gate trace of the
# scheduler also leaves the switch, but the top gives it no budget, so it takes that of a
# unit port.
if {$reset_port ne ""} {
  set_input_delay -max 830 {*}$port_clock [get_ports $reset_port]
  set_input_delay -min 40 {*}$port_clock [get_ports $reset_port]
}
if {[llength $switch_inputs] > 0} {
  set_input_delay -max 830 {*}$port_clock $switch_inputs
  set_input_delay -min 40 {*}$port_clock $switch_inputs
}
if {[llength $switch_outputs] > 0} {
  set_output_delay -max 830 {*}$port_clock $switch_outputs
  set_output_delay -min -40 {*}$port_clock $switch_outputs
}
if {[llength $xgmii_inputs] > 0} {
  set_input_delay -max 2000 -clock $xgmii_clock $xgmii_inputs
  set_input_delay -min 60 -clock $xgmii_clock $xgmii_inputs
}
if {[llength $xgmii_outputs] > 0} {
  set_output_delay -max 2000 -clock $xgmii_clock $xgmii_outputs
  set_output_delay -min -40 -clock $xgmii_clock $xgmii_outputs
}

# The mark and the step counts of the time bus feed only the local time, so they take no
# input delay and are bounded as crossings below.
if {[llength $time_inputs] > 0} {
  set_input_delay 0 -clock core_clk $time_inputs
}

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# CLOCK CROSSINGS
# No clock groups, because a clock group would override the maximum delays below. Every
# path between the domains is cut by a false path from its start instead, except those
# that start at a Gray pointer, at the storage of a FIFO or at the mark and step inputs.
proc crossing_registers {clock kind} {
  set selected {}
  foreach cell [all_registers -clock $clock -cells] {
    set name [get_full_name $cell]
    if {[string match *_gray_q* $name]} {
      set found pointer
    } elseif {[string match *fifo.mem* $name]} {
      set found storage
    } else {
      set found other
    }
    if {$found eq $kind} {
      lappend selected $cell
    }
  }
  return $selected
}

proc cut_crossing {from to inputs} {
  set_false_path -from [crossing_registers $from other] -to [get_clocks $to]
  if {[llength $inputs] > 0} {
    set_false_path -from $inputs -to [get_clocks $to]
  }
}

if {$xgmii_clock ne ""} {
  set core_side_inputs $unit_inputs
  if {$reset_port ne ""} {
    set core_side_inputs [concat [names $unit_inputs] $reset_port]
    set core_side_inputs [get_ports $core_side_inputs]
  }
  cut_crossing core_clk $xgmii_clock $core_side_inputs
  cut_crossing $xgmii_clock core_clk $xgmii_inputs

  # Each bit of a Gray pointer must reach the first synchronizer flop within 2,000 ps, less
  # than the 2,778 ps core period, so that the far side never takes two bits of one step in
  # different cycles. Hold between the unrelated clocks means nothing, so it is cut.
  # A FIFO word is written at the edge that moves the write pointer, and the read side
  # uses it only after that pointer has passed two synchronizer flops, so the word has two
  # read periods to reach a register there. It is given one, as a path of the read domain.
  foreach {from to period} [list core_clk $xgmii_clock $xgmii_period \
                               $xgmii_clock core_clk $core_period] {
    set pointers [crossing_registers $from pointer]
    set_max_delay 2000 -ignore_clock_latency -from $pointers -to [get_clocks $to]
    set_false_path -hold -from $pointers -to [get_clocks $to]
    set storage [crossing_registers $from storage]
    if {[llength $storage] > 0} {
      set_max_delay $period -ignore_clock_latency -from $storage -to [get_clocks $to]
      set_false_path -hold -from $storage -to [get_clocks $to]
    }
  }

  # The mark and mark_steps are bundled data, held for 69 core cycles and read only after
  # the mark's toggle has passed a two-flop synchronizer. The step count steps is Gray and
  # has a synchronizer of its own, and it leads the step by three core cycles, within
  # which it must reach the first flop or a stamp taken after the step is not flagged
  # UNCERTAIN. Every bit of the three gets 2,000 ps from the port, less than one core
  # period, and no hold check.
  if {[llength $time_inputs] > 0} {
    set_max_delay 2000 -ignore_clock_latency -from $time_inputs -to [get_clocks $xgmii_clock]
    set_false_path -hold -from $time_inputs -to [get_clocks $xgmii_clock]
  }
}

# EXCEPTIONS
# The resets are untimed in synthesis, before placement builds their trees. The layout
# sets KT_TIME_RESETS to time them from floorplan on.
if {![info exists ::env(KT_TIME_RESETS)] || !$::env(KT_TIME_RESETS)} {
  set resets [get_ports -quiet -filter "direction == input" {*rst_n}]
  if {[llength $resets] > 0} {
    set_false_path -from $resets
  }
}
