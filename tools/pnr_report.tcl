# Figures of one routed layout, read back by syn/layout/check_layout.py.
set results $::env(PNR_RESULTS)
set reports $::env(PNR_REPORTS)
set platform $::env(FLOW_HOME)/platforms/asap7
set out [open $::env(PNR_FIGURES) w]

# LIBRARIES AND DESIGN
# The macros have typical timing only, which serves both corners.
set nldm $platform/lib/NLDM
define_corners WC BC
foreach {corner suffix} {WC SS BC FF} {
  foreach group {AO_RVT_X_nldm_211120.lib.gz INVBUF_RVT_X_nldm_220122.lib.gz
                 OA_RVT_X_nldm_211120.lib.gz SEQ_RVT_X_nldm_220123.lib
                 SIMPLE_RVT_X_nldm_211120.lib.gz} {
    read_liberty -corner $corner $nldm/asap7sc7p5t_[string map [list X $suffix] $group]
  }
  foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
    read_liberty -corner $corner $nldm/$macro.lib
  }
}
read_db $results/6_final.odb
read_sdc $results/5_route.sdc
source $platform/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# TIMING
# Worst slack of each corner, check and clock at the capturing end, and of the crossing
# bounds: Gray pointers, FIFO storage, the mark with its step count, and the step count.
proc worst {corner delay args} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  set path [lindex $paths 0]
  return [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# The latch of a clock gate borrows from its open phase, which shows as zero slack at its
# input. Its input and the path through it to the gate are reported apart, and the setup
# figures are those of the other endpoints.
proc worst_except {corner delay skipped args} {
  set paths [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count [expr {[llength $skipped] + 1}] -endpoint_path_count 1 -sort_by_slack {*}$args]
  foreach path $paths {
    set endpoint [get_full_name [get_property $path endpoint]]
    if {[lsearch -exact $skipped $endpoint] < 0} {
      return [format "%.1f %s %s" [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] $endpoint]
    }
  }
  return none
}

set latch_inputs [all_registers -level_sensitive -data_pins]
set latch_outputs [all_registers -level_sensitive -output_pins]
set latch_names {}
foreach pin $latch_inputs {
  lappend latch_names [get_full_name $pin]
}

foreach corner {WC BC} {
  foreach clock_object [all_clocks] {
    set clock [get_name $clock_object]
    puts $out "setup $corner $clock [worst_except $corner max $latch_names -path_group $clock]"
    puts $out "hold $corner $clock [worst $corner min -path_group $clock]"
  }
  puts $out "setup $corner all [worst_except $corner max $latch_names]"
  puts $out "hold $corner all [worst $corner min]"
  if {[llength $latch_inputs] > 0} {
    puts $out "latch $corner [worst $corner max -to $latch_inputs]"
    puts $out "gate $corner [worst $corner max -through $latch_outputs]"
  }
  set pointers [get_cells -quiet -hierarchical *_gray_q*]
  set synchronizers [get_cells -quiet -hierarchical *pointer_sync.stage_q*]
  if {[llength $pointers] > 0 && [llength $synchronizers] > 0} {
    puts $out "pointer $corner [worst $corner max -from $pointers -to $synchronizers]"
  }
  set storage {}
  foreach cell [all_registers -cells] {
    if {[string match *fifo.mem* [get_full_name $cell]]} {
      lappend storage $cell
    }
  }
  if {[llength $storage] > 0} {
    puts $out "storage $corner [worst $corner max -from $storage]"
  }
  set marks [get_ports -quiet -filter "direction == input" {time_bus_mark[*] time_bus_mark_steps[*]}]
  if {[llength $marks] > 0} {
    puts $out "mark $corner [worst $corner max -from $marks]"
  }
  set steps [get_ports -quiet -filter "direction == input" {time_bus_steps[*]}]
  if {[llength $steps] > 0} {
    puts $out "steps $corner [worst $corner max -from $steps]"
  }
}
set unconstrained [find_timing_paths -path_delay max -unconstrained -group_path_count 100000]
set open_ends 0
foreach path $unconstrained {
  if {[get_property $path slack] eq "INF" || [get_property $path slack] > 1e20} {
    incr open_ends
  }
}
puts $out "unconstrained $open_ends"

# CELLS AND AREA
set block [ord::get_db_block]
set cells 0
set macro_count 0
set area 0.0
set core [$block getCoreArea]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE CORE_ANTENNACELL}
      || [string match FILLER* [$master getName]] || [string match DECAP* [$master getName]]
      || [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macro_count
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set unit [$block getDbUnitsPerMicron]
set area [expr {$area / double($unit * $unit)}]
set core_area [expr {[$core dx] * [$core dy] / double($unit * $unit)}]
puts $out "cells $cells"
puts $out "macros $macro_count"
puts $out [format "area %.1f" $area]
puts $out [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
puts $out "wiring_faults [check_wiring]"

set drc 0
set drc_report $reports/5_route_drc.rpt
if {[file exists $drc_report]} {
  set channel [open $drc_report r]
  foreach line [split [read $channel] "\n"] {
    if {[string match "*violation type*" [string tolower $line]]} {
      incr drc
    }
  }
  close $channel
  puts $out "drc $drc"
} else {
  puts $out "drc missing"
}
close $out
