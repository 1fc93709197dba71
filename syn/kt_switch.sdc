# Times in ps, loads in fF, as in the ASAP7 libraries.

# CLOCKS
set core_period 2778
set xgmii_period 6400

create_clock -name core_clk -period $core_period [get_ports core_clk]

# One receive and one transmit clock per port, as many as the design has.
set num_ports [llength [get_ports {xgmii_rx_clk[*]}]]
set clock_groups [list -group core_clk]
for {set port 0} {$port < $num_ports} {incr port} {
  create_clock -name xgmii_rx_clk_$port -period $xgmii_period [get_ports "xgmii_rx_clk\[$port\]"]
  create_clock -name xgmii_tx_clk_$port -period $xgmii_period [get_ports "xgmii_tx_clk\[$port\]"]
  lappend clock_groups -group xgmii_rx_clk_$port -group xgmii_tx_clk_$port
}

# CLOCK GATES
# Every port stops the core clock of its MAC Merge halves, its verification and its
# counters while it is parked, through kt_clock_gate (a latch open while the clock is low
# and an AND gate). The clock passes through the AND gate, so the flops behind it stay on
# core_clk with no generated clock, and the enable is checked at the gate instead. The
# enable is a flop on the ungated clock that reaches the latch within half a period.
set_clock_gating_check -setup 50 -hold 20 [get_clocks core_clk]

# Jitter of the clock sources. Clock tree skew is estimated by synthesis and later
# measured after clock tree synthesis.
set_clock_uncertainty -setup 30 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# PORT DELAYS
# Each reset input comes from a reset synchronizer outside the block on the clock of its
# domain, so it takes the delays of the other inputs of that domain. A reset also clears
# the first flop of each synchronizer of its domain, which the crossing bounds below name
# too. Those paths keep the full period of their own clock and are not cut, because the
# FIFO's reset handshake was modelled with every flop of a side taking the reset at the
# same edge.

# The XGMII pins meet a PCS on the same die, launched and captured by its own
# registers on the same clock. The maximum leaves 4,400 ps of the 6,400 ps period
# inside this block, and the minimum is the clock-to-output of the PCS register.
set xgmii_in_max 2000
set xgmii_in_min 60
# At the outputs the PCS needs its setup and wire inside the maximum, and its hold
# time shows as a negative minimum.
set xgmii_out_max 2000
set xgmii_out_min -40

# Bits of one port's lanes in a flattened XGMII bus.
proc port_bits {bus port width} {
  set names {}
  for {set bit [expr {$port * $width}]} {$bit < ($port + 1) * $width} {incr bit} {
    lappend names "$bus\[$bit\]"
  }
  return [get_ports $names]
}

for {set port 0} {$port < $num_ports} {incr port} {
  set rx_inputs [concat [port_bits xgmii_rxd $port 64] [port_bits xgmii_rxc $port 8] \
    [port_bits xgmii_rx_rst_n $port 1]]
  set_input_delay -max $xgmii_in_max -clock xgmii_rx_clk_$port $rx_inputs
  set_input_delay -min $xgmii_in_min -clock xgmii_rx_clk_$port $rx_inputs
  set tx_outputs [concat [port_bits xgmii_txd $port 64] [port_bits xgmii_txc $port 8]]
  set_output_delay -max $xgmii_out_max -clock xgmii_tx_clk_$port $tx_outputs
  set_output_delay -min $xgmii_out_min -clock xgmii_tx_clk_$port $tx_outputs
  set_input_delay -max $xgmii_in_max -clock xgmii_tx_clk_$port [port_bits xgmii_tx_rst_n $port 1]
  set_input_delay -min $xgmii_in_min -clock xgmii_tx_clk_$port [port_bits xgmii_tx_rst_n $port 1]
}

# The AXI4-Lite and AXI4-Stream ports and the interrupt meet an interconnect on the
# core clock. Each side gets 30% of the period, so a path that passes straight
# through this block from input to output still has 40% for its own logic.
set core_in_max 830
set core_in_min 40
set core_out_max 830
set core_out_min -40

set core_inputs [get_ports -filter "direction == input" \
  {s_axil_* s_axis_cpu_* m_axis_cpu_* core_rst_n}]
set core_outputs [get_ports -filter "direction == output" {s_axil_* s_axis_cpu_* m_axis_cpu_* irq pps}]
set_input_delay -max $core_in_max -clock core_clk $core_inputs
set_input_delay -min $core_in_min -clock core_clk $core_inputs
set_output_delay -max $core_out_max -clock core_clk $core_outputs
set_output_delay -min $core_out_min -clock core_clk $core_outputs

# The gate states and HOLD are read by trace on the core clock, and a change whose time is
# reached at one edge must be seen in the cycle after it (the gate target). Without a delay
# their paths would be untimed and built for area, so they are held to the same budget as
# the other core outputs.
set sched_outputs [get_ports {sched_gates* sched_hold*}]
set_output_delay -max $core_out_max -clock core_clk $sched_outputs
set_output_delay -min $core_out_min -clock core_clk $sched_outputs

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# CLOCK CROSSINGS
# Every path between two domains ends at one of two kinds of register. A bit into a
# kt_sync (Gray pointers, the FIFO reset handshake, the time bus's toggle and Gray step
# count, status levels) must settle within 2,000 ps, less than the 2,778 ps core period,
# the faster clock of every pair, so that the far side takes it at its next edge as the
# old or the new value. A Gray pointer or count needs that to move by one step at a time,
# and the FIFO's reset handshake was modelled on it.
# Bundled data (a FIFO word in mem, the mark and mark_steps of the time bus) is launched at
# the edge that steps the Gray pointer or flips the mark toggle that announces it, and held
# until well after it is read. The reader takes it at the third edge of its own clock at
# the earliest, one edge after the announcing bit leaves the two synchronizer flops, which
# is more than two reading periods after the launch. It is held to one reading period,
# which leaves the other for setup and the skew between the two clock trees.
# Hold between unrelated clocks means nothing and is cut. No clock group or false path is
# set between the domains, because either would override these bounds.
set crossing_max 2000

proc registers_named {clock patterns} {
  set cells {}
  foreach cell [all_registers -clock $clock -cells] {
    set name [get_full_name $cell]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend cells $cell
        break
      }
    }
  }
  return $cells
}

set domains [list core_clk]
set reading_period(core_clk) $core_period
for {set port 0} {$port < $num_ports} {incr port} {
  lappend domains xgmii_rx_clk_$port xgmii_tx_clk_$port
  set reading_period(xgmii_rx_clk_$port) $xgmii_period
  set reading_period(xgmii_tx_clk_$port) $xgmii_period
}

foreach domain $domains {
  set synchronizers($domain) [registers_named $domain {*sync?stage_q*}]
  set bundled($domain) [registers_named $domain {*fifo?mem*}]
}
lappend bundled(core_clk) {*}[registers_named core_clk {u_time?u_clock?mark_q*
  u_time?u_clock?mark_steps_q*}]

foreach from $domains {
  foreach to $domains {
    if {$from eq $to} {
      continue
    }
    if {[llength $synchronizers($to)] > 0} {
      set_max_delay $crossing_max -ignore_clock_latency -from [get_clocks $from] \
        -to $synchronizers($to)
      set_false_path -hold -from [get_clocks $from] -to $synchronizers($to)
    }
    if {[llength $bundled($from)] > 0} {
      set_max_delay $reading_period($to) -ignore_clock_latency -from $bundled($from) \
        -to [get_clocks $to]
      set_false_path -hold -from $bundled($from) -to [get_clocks $to]
    }
  }
}
