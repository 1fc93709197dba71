# Times in ps, loads in fF, as in the ASAP7 libraries.

# CLOCKS
set core_period 2778

create_clock -name core_clk -period $core_period [get_ports core_clk]

set_clock_uncertainty -setup 30 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# PORT DELAYS
# Ports that meet another unit on the core clock share the period equally with it:
# 1,389 ps outside the unit for its partner's logic and the wire between them. A path
# from a register of one unit to a register of the next then meets the core clock, but
# a path that runs straight through a unit from input to output has no time left.
set unit_max [expr {0.5 * $core_period}]
set unit_min 40
set unit_inputs [get_ports -filter "direction == input" {sched_* mm_* regs_* time_bus_* port_up}]
# The gate trace (gate_states) leaves the switch, but the top constraints give it no
# budget, so it takes that of a unit port.
set unit_outputs [get_ports -filter "direction == output" {sched_* mm_* regs_* gate_states*}]
set_input_delay -max $unit_max -clock core_clk $unit_inputs
set_input_delay -min $unit_min -clock core_clk $unit_inputs
set_output_delay -max $unit_max -clock core_clk $unit_outputs
set_output_delay -min -$unit_min -clock core_clk $unit_outputs

# Ports of the switch keep the budgets of the top constraints.
set_input_delay -max 830 -clock core_clk [get_ports core_rst_n]
set_input_delay -min 40 -clock core_clk [get_ports core_rst_n]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# EXCEPTIONS
# The reset is untimed until the layout builds its tree, as in the top constraints.
if {![info exists ::env(KT_TIME_RESETS)] || !$::env(KT_TIME_RESETS)} {
  set_false_path -from [get_ports core_rst_n]
}
