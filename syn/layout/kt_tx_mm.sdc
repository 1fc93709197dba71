# Times in ps, loads in fF, as in the ASAP7 libraries.

# CLOCKS
set core_period 2778
set xgmii_period 6400

create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name xgmii_tx_clk -period $xgmii_period [get_ports xgmii_tx_clk]

set_clock_uncertainty -setup 30 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# PORT DELAYS
# Ports that meet another unit on the core clock share the period equally with it:
# 1,389 ps outside the unit for its partner's logic and the wire between them. A path
# from a register of one unit to a register of the next then meets the core clock, but
# a path that runs straight through a unit from input to output has no time left.
set unit_max [expr {0.5 * $core_period}]
set unit_min 40
set core_inputs [get_ports -filter "direction == input" {emac_in_* pmac_in_* mm_* two_step_* time_bus_now* time_bus_step time_bus_mark_toggle}]
set core_outputs [get_ports -filter "direction == output" {emac_in_* pmac_in_* mm_* two_step_* time_locked}]
set_input_delay -max $unit_max -clock core_clk $core_inputs
set_input_delay -min $unit_min -clock core_clk $core_inputs
set_output_delay -max $unit_max -clock core_clk $core_outputs
set_output_delay -min -$unit_min -clock core_clk $core_outputs

# The mark of the time bus feeds only the local time, so it takes no input delay and is
# bounded as a crossing below.
set mark_inputs [get_ports {time_bus_mark[*]}]
set_input_delay 0 -clock core_clk $mark_inputs

# Ports of the switch keep the budgets of the top constraints.
set_input_delay -max 830 -clock core_clk [get_ports core_rst_n]
set_input_delay -min 40 -clock core_clk [get_ports core_rst_n]
set_input_delay -max 2000 -clock xgmii_tx_clk [get_ports xgmii_tx_rst_n]
set_input_delay -min 60 -clock xgmii_tx_clk [get_ports xgmii_tx_rst_n]
set_output_delay -max 2000 -clock xgmii_tx_clk [get_ports {xgmii_txd* xgmii_txc*}]
set_output_delay -min -40 -clock xgmii_tx_clk [get_ports {xgmii_txd* xgmii_txc*}]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# CLOCK CROSSINGS
# The top puts the domains in asynchronous clock groups, which would also override the
# maximum delay on the Gray pointers below. Here every path between the domains is cut
# by a false path instead, except those that start at a Gray pointer register.
proc crossing_starts {clock pointers} {
  set starts {}
  foreach cell [all_registers -clock $clock -cells] {
    if {[string match *_gray_q* [get_full_name $cell]] == $pointers} {
      lappend starts $cell
    }
  }
  return $starts
}

proc cut_crossing {from to inputs} {
  set_false_path -from [crossing_starts $from 0] -to [get_clocks $to]
  set_false_path -from $inputs -to [get_clocks $to]
}

cut_crossing core_clk xgmii_tx_clk [get_ports -filter "direction == input" {core_rst_n emac_in_* pmac_in_* mm_* two_step_* time_bus_now* time_bus_step time_bus_mark_toggle}]
cut_crossing xgmii_tx_clk core_clk [get_ports xgmii_tx_rst_n]

# Each bit of a Gray pointer must reach the first synchronizer flop within 2,000 ps, less
# than the 2,778 ps core period, so that the far side never takes two bits of one step
# in different cycles. Hold between the unrelated clocks means nothing, so it is cut.
foreach {from to} {core_clk xgmii_tx_clk xgmii_tx_clk core_clk} {
  set pointers [crossing_starts $from 1]
  set_max_delay 2000 -ignore_clock_latency -from $pointers -to [get_clocks $to]
  set_false_path -hold -from $pointers -to [get_clocks $to]
}

# The mark is bundled data. It is held for 69 core cycles, and the local time reads it only
# after its toggle has passed a two-flop synchronizer, at least two XGMII cycles later.
# Each mark bit must therefore settle within 2,000 ps of the port, less than the 2,778 ps
# core period, and its hold check is cut like that of the pointers.
set_max_delay 2000 -ignore_clock_latency -from $mark_inputs -to [get_clocks xgmii_tx_clk]
set_false_path -hold -from $mark_inputs -to [get_clocks xgmii_tx_clk]

# EXCEPTIONS
# The resets are untimed until the layout builds their trees, as in the top constraints.
if {![info exists ::env(KT_TIME_RESETS)] || !$::env(KT_TIME_RESETS)} {
  set_false_path -from [get_ports {core_rst_n xgmii_tx_rst_n}]
}
