# =============================================================================
# sta.tcl : slow-corner setup timing of a synthesized netlist
# =============================================================================

set top     $::env(PK_TOP)
set summary $::env(PK_SUMMARY)

read_db $::env(PK_DB)
foreach lib $::env(PK_LIBS) {
  read_liberty $lib
}
read_sdc $::env(PK_SDC)
set_dont_use $::env(PK_DONT_USE)

# -----------------------------------------------------------------------------
# Path measures
# -----------------------------------------------------------------------------

proc pin_instance {pin} {
  if {[get_property $pin is_port]} {
    return ""
  }
  return [get_full_name [get_cells -of_objects $pin]]
}

# Cells between the launching and capturing element, not counting buffers
# and inverters
proc logic_levels {path_end} {
  set instances {}
  set buffers   0
  foreach point [get_property $path_end points] {
    set pin  [get_property $point pin]
    set inst [pin_instance $pin]
    if {$inst ne "" && [lsearch -exact $instances $inst] < 0} {
      lappend instances $inst
      set cell [get_name [get_property [get_cells -of_objects $pin] liberty_cell]]
      if {[regexp {^(BUF|INV|HB)} $cell]} {
        incr buffers
      }
    }
  }
  set levels [llength $instances]
  set start  [get_property $path_end startpoint]
  if {![get_property $start is_port]} {
    incr levels -1
  }
  set end [get_property $path_end endpoint]
  if {![get_property $end is_port]} {
    incr levels -1
  }
  return [list [expr {$levels - $buffers}] $buffers]
}

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------

set cells  0
set macros 0
set area   0.0
foreach inst [get_cells *] {
  set cell [get_property $inst liberty_cell]
  incr cells
  set area [expr {$area + [get_property $cell area]}]
  if {[regexp {^fake} [get_name $cell]]} {
    incr macros
  }
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# Register name without bit indices, flop type or pin, so that the bits of
# one register form one group
proc register_group {pin} {
  set name [get_full_name $pin]
  if {[regexp {^_[0-9]+_/} $name]} {
    # Flops that synthesis left unnamed take the name of their output net
    set outputs [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == output"]
    set name [get_full_name [get_nets -of_objects [lindex $outputs 0]]]
  }
  regsub {\$_[A-Z0-9_]+_/[A-Z0-9]+$} $name {} name
  regsub {/[A-Za-z0-9_]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc path_row {path_end start end} {
  lassign [logic_levels $path_end] levels buffers
  return [format "%-8.1f %-6d %-5d %-56s %s" \
    [get_property $path_end slack] $levels $buffers $start $end]
}

# Each search frees the paths of the one before, so a count comes first
proc setup_summary {} {
  set failing [llength [find_timing_paths -path_delay max \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]]
  set wns "none"
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1 \
                      -endpoint_path_count 1 -sort_by_slack] {
    set slack [get_property $path_end slack]
    if {$wns eq "none" || $slack < $wns} {
      set wns $slack
    }
  }
  if {$wns ne "none"} {
    set wns [format %.1f $wns]
  }
  return [list $wns $failing]
}

proc path_tables {paths} {
  set header [format "%-8s %-6s %-5s %-56s %s" slack levels bufs start end]
  set lines [list "Worst paths by register group" $header]
  set seen {}
  foreach path_end $paths {
    set start [register_group [get_property $path_end startpoint]]
    set end   [register_group [get_property $path_end endpoint]]
    if {[lsearch -exact $seen "$start $end"] < 0 && [llength $seen] < 10} {
      lappend seen "$start $end"
      lappend lines [path_row $path_end $start $end]
    }
  }
  lappend lines "" "Worst paths" $header
  foreach path_end [lrange $paths 0 9] {
    lappend lines [path_row $path_end \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  lappend lines ""
  return [join $lines "\n"]
}

proc worst_paths {} {
  return [find_timing_paths -path_delay max -group_path_count 5000 \
    -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
}

# Endpoints and worst slack for each pair of clocks, which shows that the
# crossing paths are timed
proc clock_pair_row {from to} {
  set count 0
  set wns   "none"
  foreach path_end [find_timing_paths -path_delay max -from [get_clocks $from] \
                      -to [get_clocks $to] -group_path_count 1000000 \
                      -endpoint_path_count 1] {
    incr count
    set slack [get_property $path_end slack]
    if {$wns eq "none" || $slack < $wns} {
      set wns $slack
    }
  }
  if {$wns ne "none"} {
    set wns [format %.1f $wns]
  }
  return [format "%-24s %6d endpoints, WNS %s ps" "$from to $to" $count $wns]
}

set clock_pairs {}
if {[llength [all_clocks]] > 1} {
  foreach from [all_clocks] {
    foreach to [all_clocks] {
      lappend clock_pairs [list [get_name $from] [get_name $to]]
    }
  }
}

set clocks [lmap clock [all_clocks] {
  format {%s %g ps} [get_name $clock] [get_property $clock period]
}]

set out [open $summary w]
puts $out "Design            $top ($::env(PK_VARIANT))"
puts $out "Target            make synth"
puts $out "Corner            WC (ASAP7 SS libraries), ideal clocks with uncertainty, no wire load"
puts $out "Clocks            [join $clocks {, }]"
puts $out "Memory limit      $::env(PK_MEMORY_LIMIT) bits"
puts $out "Cells             $cells"
puts $out "Macros            $macros"
puts $out [format "Area              %.1f um2" $area]

# Netlist as synthesized
lassign [setup_summary] netlist_wns netlist_failing
set netlist_tables [path_tables [worst_paths]]
puts $out "Netlist WNS       $netlist_wns ps"
puts $out "Netlist failing   $netlist_failing endpoints"

# Synthesis leaves single gates driving large loads, which placement buffers.
# Gain-based buffering before timing separates logic depth from those missing
# buffer trees. Ports are buffered first, as the flow does before placement,
# because the input drive of the constraints would otherwise carry a whole
# fanout.
buffer_ports
repair_design -pre_placement
lassign [setup_summary] repaired_wns repaired_failing
puts $out "Repaired WNS      $repaired_wns ps"
puts $out "Repaired failing  $repaired_failing endpoints"
foreach pair $clock_pairs {
  puts $out "Clock pair        [clock_pair_row {*}$pair]"
}
puts $out ""

puts $out "After electrical repair\n"
puts $out [path_tables [worst_paths]]
puts $out "Netlist as synthesized, before electrical repair\n"
puts $out $netlist_tables
close $out

report_tns -max >> $summary
foreach pair $clock_pairs {
  lassign $pair from to
  if {$from eq $to} {
    continue
  }
  report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
    -fields {fanout slew cap net} -digits 1 >> $summary
}
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack -fields {fanout slew cap net} \
  -digits 1 >> $summary
