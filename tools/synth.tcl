proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# SETTINGS
# Given by tools/synth.mk through the environment.
set top [env_or SYN_TOP kt_switch]
set filelist [env_or SYN_FILELIST rtl/kt_switch.f]  ;# without checkers
set params [env_or SYN_PARAMS ""]  ;# NAME=VALUE words for the top
set sdc [env_or SYN_SDC syn/kt_switch.sdc]
set out [env_or SYN_OUT build/syn]
set units [env_or SYN_UNITS ""]  ;# modules kept as levels, one report line each
set threads [env_or SYN_THREADS 8]
set effort [env_or SYN_EFFORT 2]
set platform $::env(FLOW_HOME)/platforms/asap7

# LIBRARIES
# Slow corner, regular threshold. The standard cells come first because the first
# library sets the time unit, ps here, while the macro libraries are in ns.
set nldm $platform/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $nldm/asap7sc7p5t_$group
}
set macros {fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64}
foreach macro $macros {
  read_liberty $nldm/$macro.lib
}

# The platform's own list of cells that layout cannot use.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $platform/lef/$macro.lef
}

set_thread_count $threads

# DESIGN
set files {}
set channel [open $filelist r]
foreach line [split [read $channel] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line ne ""} {
    lappend files $line
  }
}
close $channel

set read_options [list -top $top -define KT_ASAP7_MACROS]
foreach param $params {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$files

if {$units ne ""} {
  set_keep_hierarchy -in_place {*}$units
}
set_design_rules -same_polarity

# Buffer trees are built here rather than left to layout, so that the slack of a
# unit does not count a net to dozens of macro pins as one unbuffered wire.
set_layout_estimate -figures {pin_trees 4 hand_over 0}

read_sdc $sdc
set_max_fanout 24 [current_design]

# BUILD
synthesize -effort $effort
file mkdir $out
write_netlist $out/$top.v

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_checks -path_count 20 > $out/paths.txt
report_estimate > $out/estimate.txt
source [file dirname [info script]]/synth_units.tcl
report_units $out/units.txt $units

# CLOCK CROSSINGS
# Registers of each clock that the crossing patterns of the constraints find, then every
# endpoint of a path from one clock to the others with its slack and start.
set channel [open $out/crossings.txt w]
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
foreach clock_name $clock_names {
  array unset found
  foreach kind {synchronizer fifo_word time_mark} {
    set found($kind) 0
  }
  foreach cell [all_registers -clock $clock_name -cells] {
    set name [get_full_name $cell]
    if {[string match {*sync?stage_q*} $name]} {
      incr found(synchronizer)
    } elseif {[string match {*fifo?mem*} $name]} {
      incr found(fifo_word)
    } elseif {[string match {u_time?u_clock?mark_q*} $name] ||
              [string match {u_time?u_clock?mark_steps_q*} $name]} {
      incr found(time_mark)
    }
  }
  puts $channel [format "registers %-16s synchronizer %6d fifo_word %6d time_mark %4d" \
    $clock_name $found(synchronizer) $found(fifo_word) $found(time_mark)]
}
close $channel
foreach from $clock_names {
  set others [lsearch -all -inline -not -exact $clock_names $from]
  set channel [open $out/crossings.txt a]
  puts $channel "crossing $from"
  close $channel
  report_checks -from [get_clocks $from] -to [get_clocks $others] -path_count 100000 \
    -format end >> $out/crossings.txt
}

# RESETS
# The worst path from each reset input, timed like any other input.
set channel [open $out/resets.txt w]
close $channel
foreach reset [env_or SYN_RESETS ""] {
  set channel [open $out/resets.txt a]
  puts $channel "reset $reset"
  close $channel
  report_checks -from [get_ports $reset] -path_count 1 -format end >> $out/resets.txt
}
