# A cell belongs to the unit instance at the head of its name, and per-port
# instances (gen_port[3].u_rx_mm) are added up under one unit.
proc instance_of {name} {
  if {[regexp {^\\?((gen_port\[[0-9]+\][./])?u_[A-Za-z0-9_]+)[./]} $name -> instance]} {
    return $instance
  }
  return top
}

proc unit_of {name} {
  return [lindex [split [instance_of $name] ./] end]
}

proc worse {table key slack} {
  upvar $table worst
  if {![info exists worst($key)] || $slack < $worst($key)} {
    set worst($key) $slack
    return 1
  }
  return 0
}

proc report_units {file units} {
  array set cells {}
  array set flops {}
  array set macros {}
  array set instances {}
  array set worst {}
  array set worst_pin {}
  array set failing {}
  array set failing_names {}
  array set timed {}
  array set clock_worst {}

  # COUNTS
  foreach cell [get_cells -hierarchical *] {
    set name [get_full_name $cell]
    set unit [unit_of $name]
    incr cells($unit)
    if {[get_property $cell is_macro]} {
      incr macros($unit)
    }
    set instances($unit,[instance_of $name]) 1
  }
  foreach cell [all_registers -cells] {
    incr flops([unit_of [get_full_name $cell]])
  }

  # SLACK BY CLOCK
  set clocks {}
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    lappend clocks $clock_name
    set timed($clock_name) 0
    foreach pin [all_registers -clock $clock_name -data_pins] {
      set slack [get_property $pin slack_max]
      if {$slack < 1e29} {
        incr timed($clock_name)
        worse clock_worst $clock_name $slack
        set unit [unit_of [get_full_name $pin]]
        set key $unit,$clock_name
        if {[worse worst $key $slack]} {
          set worst_pin($key) $pin
        }
        if {$slack < 0} {
          incr failing($unit)
          incr failing_names([regsub -all {\[[0-9]+\]} [get_full_name $pin] {[*]}])
        }
      }
    }
  }

  # Macros take the core clock.
  foreach cell [get_cells -hierarchical -filter "is_macro" *] {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      set slack [get_property $pin slack_max]
      if {$slack < 1e29} {
        set unit [unit_of [get_full_name $pin]]
        set key $unit,core_clk
        if {[worse worst $key $slack]} {
          set worst_pin($key) $pin
        }
        if {$slack < 0} {
          incr failing($unit)
        }
      }
    }
  }

  # Output ports count for the top, under the clock of their output delay.
  foreach port [all_outputs] {
    set slack [get_property $port slack_max]
    if {$slack < 1e29} {
      set name [get_full_name $port]
      set clock_name [expr {[string match xgmii_tx* $name] ? "xgmii_tx_clk_0" : "core_clk"}]
      if {[worse worst top,$clock_name $slack]} {
        set worst_pin(top,$clock_name) $port
      }
    }
  }

  # Registers that each clock times, so that a clock that reaches none shows.
  set channel [open [file dirname $file]/clocks.txt w]
  foreach clock_name $clocks {
    set value [expr {[info exists clock_worst($clock_name)] ? \
      [format %.0f $clock_worst($clock_name)] : "-"}]
    puts $channel [format "%-16s %8d %9s" $clock_name $timed($clock_name) $value]
  }
  close $channel

  # TABLE
  # Clocks of one kind are reported as one column, the worst of all ports.
  set columns {}
  foreach clock_name $clocks {
    set column [regsub {_[0-9]+$} $clock_name ""]
    if {[lsearch -exact $columns $column] < 0} {
      lappend columns $column
    }
  }

  set channel [open $file w]
  puts $channel [format "%-18s %9s %9s %8s %7s %s %8s" unit instances cells flops macros \
    [join [lmap column $columns {format "%16s" $column}] " "] failing]
  set names [lsort [array names cells]]
  foreach unit $names {
    set count [llength [array names instances "$unit,*"]]
    set figures {}
    foreach column $columns {
      set value ""
      foreach clock_name $clocks {
        if {[regsub {_[0-9]+$} $clock_name ""] eq $column && [info exists worst($unit,$clock_name)]} {
          if {$value eq "" || $worst($unit,$clock_name) < $value} {
            set value $worst($unit,$clock_name)
          }
        }
      }
      lappend figures [format "%16s" [expr {$value eq "" ? "-" : [format %.0f $value]}]]
    }
    puts $channel [format "%-18s %9d %9d %8d %7d %s %8d" $unit $count $cells($unit) \
      [expr {[info exists flops($unit)] ? $flops($unit) : 0}] \
      [expr {[info exists macros($unit)] ? $macros($unit) : 0}] [join $figures " "] \
      [expr {[info exists failing($unit)] ? $failing($unit) : 0}]]
  }
  close $channel

  # FAILING ENDPOINTS
  # Endpoints that miss, by register with indexes folded, then the worst path of
  # each unit and clock.
  set channel [open [file rootname $file]_failing_registers.txt w]
  foreach name [lsort [array names failing_names]] {
    puts $channel [format "%8d %s" $failing_names($name) $name]
  }
  close $channel

  set channel [open [file rootname $file]_failing.txt w]
  close $channel
  foreach key [lsort [array names worst]] {
    if {$worst($key) < 0} {
      report_checks -to $worst_pin($key) >> [file rootname $file]_failing.txt
    }
  }
}
