# Pre-placement timing and size report of the synthesized netlist
#
# Run as: sta -exit syn/report.tcl with SYN_NETLIST, SYN_SDC, SYN_REPORT,
# SYN_TOP, WC_LIB_FILES and BC_LIB_FILES set in the environment.

set netlist $::env(SYN_NETLIST)
set report_file $::env(SYN_REPORT)

# Corners
# A library that both corners share (the register-file macro has one corner
# only) is read the second time from a copy under another library name, since
# the tool keeps only the first library of a name.
define_corners WC BC
set libraries_read {}
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    if {[lsearch -exact $libraries_read $lib] >= 0} {
      set copy [file join [file dirname $report_file] "[file rootname [file tail $lib]]_$corner.lib"]
      set source [open $lib r]
      set text [read $source]
      close $source
      regsub {library\s*\(\s*([A-Za-z0-9_]+)\s*\)} $text "library(\\1_$corner)" text
      set target [open $copy w]
      puts -nonewline $target $text
      close $target
      set lib $copy
    }
    read_liberty -corner $corner $lib
    lappend libraries_read $lib
  }
}

read_verilog $netlist
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# Clocks stay ideal and reset pins are left out, because the clock and reset
# trees are only built at placement.
unset_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 0

set report [open $report_file w]

# Size
set cell_count 0
set area 0.0
foreach cell [get_cells *] {
  incr cell_count
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
}
puts $report "Cell count: $cell_count"
puts $report [format "Area: %.1f um2" $area]

# Worst slacks
set setup_slack [worst_slack -max -corner WC]
set hold_slack [worst_slack -min -corner BC]
puts $report [format "Worst setup slack (WC): %.1f ps" $setup_slack]
puts $report [format "Worst hold slack (BC): %.1f ps" $hold_slack]
puts $report [format "Total negative setup slack (WC): %.1f ps" [total_negative_slack -max -corner WC]]
puts $report ""

# Ten worst setup paths, over all ports and then between flops
proc worst_paths {report title args} {
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
  set rows {}
  foreach path $paths {
    lappend rows [list [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  puts $report "$title:"
  puts $report [format "%10s  %s" "slack/ps" "startpoint -> endpoint"]
  foreach row [lrange [lsort -real -index 0 $rows] 0 9] {
    puts $report [format "%10.1f  %s -> %s" {*}$row]
  }
  puts $report ""
}

# Replicated stimulus registers
# Every partition drives its chains from its own copy of the phase-shifter output
# register, kept apart by keep attributes. A copy with fewer flops than its
# partition has chains was merged into another one.
set cluster_chains 60
set shared_chains 64
set partitions 17
array set copy_flops {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  set copy_flops($partition) 0
}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {![string match "*scan_in_q*" $name]} {
    continue
  }
  if {![string match "*DFF*" [get_property [get_property $cell liberty_cell] name]]} {
    continue
  }
  if {[regexp {g_cluster_copy\[([0-9]+)\]\.cluster_scan_in_q} $name -> partition]} {
    incr copy_flops($partition)
  } elseif {[regexp {u_phase_shifter\.shared_scan_in_q} $name]} {
    incr copy_flops([expr {$partitions - 1}])
  }
}
set intact 0
set copy_rows {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  set width [expr {$partition == $partitions - 1 ? $shared_chains : $cluster_chains}]
  if {$copy_flops($partition) == $width} {
    incr intact
  }
  lappend copy_rows [format "  partition %2d: %3d of %3d flops" $partition $copy_flops($partition) $width]
}
puts $report "Stimulus register copies: $intact of $partitions intact"
puts $report [join $copy_rows "\n"]
puts $report ""

# Replicated MBIST command registers
# Every partition takes its collar command (20 bits) and active levels (32 bits)
# from its own register in the MBIST controller, kept apart like the stimulus
# copies. The check follows each port bit to the flop that drives it, so it does
# not depend on the names that synthesis gives the flops. A bit counts for its
# partition when a flop drives it and no other partition's bit.
proc driving_flop {net} {
  # Buffers and inverters between a flop and a port are passed through, since an
  # ASAP7 flop drives its output inverted
  for {set depth 0} {$depth < 4} {incr depth} {
    set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $drivers] != 1} {
      return ""
    }
    set cell [get_cells -of_objects $drivers]
    set type [get_property [get_property $cell liberty_cell] name]
    if {[string match "*DFF*" $type]} {
      return [get_full_name $cell]
    }
    if {![string match "BUF*" $type] && ![string match "INV*" $type]} {
      return ""
    }
    set net [get_nets -of_objects [get_pins -of_objects $cell -filter "direction == input"]]
  }
  return ""
}

set command_bits 20
set active_bits 32
set command_width [expr {$command_bits + $active_bits}]
array set driver_partitions {}
array set bit_driver {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  set names {}
  for {set bit 0} {$bit < $command_bits} {incr bit} {
    lappend names "lbist_mem_cmd\[[expr {$partition * $command_bits + $bit}]\]"
  }
  for {set bit 0} {$bit < $active_bits} {incr bit} {
    lappend names "lbist_mem_active\[[expr {$partition * $active_bits + $bit}]\]"
  }
  foreach name $names {
    set bit_driver($partition,$name) ""
    set net [get_nets -quiet $name]
    if {[llength $net] == 0} {
      continue
    }
    set driver [driving_flop $net]
    if {$driver ne ""} {
      set bit_driver($partition,$name) $driver
      lappend driver_partitions($driver) $partition
    }
  }
}
array set command_flops {}
foreach key [array names bit_driver] {
  set partition [lindex [split $key ","] 0]
  if {![info exists command_flops($partition)]} {
    set command_flops($partition) 0
  }
  set driver $bit_driver($key)
  if {$driver ne "" && [llength [lsort -unique $driver_partitions($driver)]] == 1} {
    incr command_flops($partition)
  }
}
set intact 0
set copy_rows {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  if {$command_flops($partition) == $command_width} {
    incr intact
  }
  lappend copy_rows [format "  partition %2d: %3d of %3d flops" $partition $command_flops($partition) $command_width]
}
puts $report "MBIST command register copies: $intact of $partitions intact"
puts $report [join $copy_rows "\n"]
puts $report ""

# Replicated clock controller output stages
# Every partition's scan enable and every cluster's PE clock force leave the clock
# controller through two register stages of their own, kept apart like the copies
# above although every copy holds the same value. The check follows each port bit
# back through the OR with the memory BIST force to its last-stage flop, and from
# that flop's D pin to its first-stage flop. A stage counts for its bit when its
# flop drives no other bit of the check.
proc flops_behind {net} {
  set flops {}
  set nets [list $net]
  for {set depth 0} {$depth < 4 && [llength $nets] > 0} {incr depth} {
    set next {}
    foreach net $nets {
      foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
        set cell [get_cells -of_objects $driver]
        if {[string match "*DFF*" [get_property [get_property $cell liberty_cell] name]]} {
          lappend flops [get_full_name $cell]
          continue
        }
        foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
          set input [get_nets -quiet -of_objects $pin]
          if {[llength $input] != 0} {
            lappend next $input
          }
        }
      }
    }
    set nets $next
  }
  return [lsort -unique $flops]
}

proc data_net {flop} {
  foreach pin [get_pins -of_objects [get_cells $flop] -filter "direction == input"] {
    if {[get_property $pin name] eq "D"} {
      return [get_nets -quiet -of_objects $pin]
    }
  }
  return ""
}

set clusters 16
array set stage_bits {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  set stage_bits($partition) [list "lbist_part_se\[$partition\]"]
  if {$partition < $clusters} {
    lappend stage_bits($partition) "lbist_clu_pe_clk_force\[$partition\]"
  }
}
array set last_flops {}
array set last_bits {}
foreach partition [array names stage_bits] {
  foreach name $stage_bits($partition) {
    set last_flops($name) {}
    set net [get_nets -quiet $name]
    if {[llength $net] == 0} {
      continue
    }
    set last_flops($name) [flops_behind $net]
    foreach flop $last_flops($name) {
      lappend last_bits($flop) $name
    }
  }
}
array set last_stage {}
array set first_stage {}
array set first_bits {}
foreach name [array names last_flops] {
  set own {}
  foreach flop $last_flops($name) {
    if {[llength [lsort -unique $last_bits($flop)]] == 1} {
      lappend own $flop
    }
  }
  set last_stage($name) ""
  set first_stage($name) ""
  if {[llength $own] != 1} {
    continue
  }
  set last_stage($name) [lindex $own 0]
  set net [data_net $last_stage($name)]
  if {[llength $net] != 0} {
    set first_stage($name) [driving_flop $net]
  }
  if {$first_stage($name) ne ""} {
    lappend first_bits($first_stage($name)) $name
  }
}
set intact 0
set copy_rows {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  set stage_flops 0
  foreach name $stage_bits($partition) {
    if {$last_stage($name) ne ""} {
      incr stage_flops
    }
    set first $first_stage($name)
    if {$first ne "" && [llength [lsort -unique $first_bits($first)]] == 1} {
      incr stage_flops
    }
  }
  set stage_width [expr {2 * [llength $stage_bits($partition)]}]
  if {$stage_flops == $stage_width} {
    incr intact
  }
  lappend copy_rows [format "  partition %2d: %3d of %3d flops" $partition $stage_flops $stage_width]
}
puts $report "Clock controller output stage copies: $intact of $partitions intact"
puts $report [join $copy_rows "\n"]
puts $report ""

# Replicated quiesce outputs
# Every partition takes its isolation and macro write block from flops of its own in
# the quiesce unit, kept apart like the copies above. A bit counts for its partition
# when a flop drives it and no bit of another partition.
array set quiesce_driver {}
array set quiesce_partitions {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  foreach name [list "lbist_part_iso\[$partition\]" "lbist_part_macro_wblock\[$partition\]"] {
    set quiesce_driver($partition,$name) ""
    set net [get_nets -quiet $name]
    if {[llength $net] == 0} {
      continue
    }
    set driver [driving_flop $net]
    if {$driver ne ""} {
      set quiesce_driver($partition,$name) $driver
      lappend quiesce_partitions($driver) $partition
    }
  }
}
set intact 0
set copy_rows {}
for {set partition 0} {$partition < $partitions} {incr partition} {
  set own 0
  foreach key [array names quiesce_driver "$partition,*"] {
    set driver $quiesce_driver($key)
    if {$driver ne "" && [llength [lsort -unique $quiesce_partitions($driver)]] == 1} {
      incr own
    }
  }
  if {$own == 2} {
    incr intact
  }
  lappend copy_rows [format "  partition %2d: %3d of %3d flops" $partition $own 2]
}
puts $report "Quiesce output copies: $intact of $partitions intact"
puts $report [join $copy_rows "\n"]
puts $report ""

worst_paths $report "Ten worst setup paths (WC)"
worst_paths $report "Ten worst setup paths between flops (WC)" \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]
close $report

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout cap slew} >> $report_file
