# OpenSTA run on a synthesized or routed netlist at one corner
# Run as: KGL_TOP=... KGL_NETLIST=... KGL_SDC=... KGL_LIBS="..." KGL_CORNER=WC
#   KGL_REPORT=... [KGL_SPEF=...] sta -no_splash -exit syn/sta.tcl

foreach name {KGL_TOP KGL_NETLIST KGL_SDC KGL_LIBS KGL_CORNER KGL_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "sta: $name is not set"
  }
}
set top $::env(KGL_TOP)
set corner $::env(KGL_CORNER)
set routed [expr {[info exists ::env(KGL_SPEF)] && $::env(KGL_SPEF) ne ""}]
set endpoint_count 20

# The ASAP7 libraries carry timing groups on output pins that STA skips
suppress_msg 1212

foreach lib $::env(KGL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KGL_NETLIST)
link_design $top
read_sdc $::env(KGL_SDC)

if {$routed} {
  read_spef $::env(KGL_SPEF)
  set_propagated_clock [all_clocks]
} else {
  # Resets are unbuffered before placement, so only data pins are timed
  set sta_recovery_removal_checks_enabled 0
}

if {![check_setup -verbose]} {
  error "sta: check_setup found problems"
}

set report [open $::env(KGL_REPORT) w]
proc out {line} {
  puts $::report $line
  puts $line
}

# Cells, area, flops and macros per unit
set registers {}
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set units {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![info exists cell_area($ref)]} {
    set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
    if {$lib_cell eq ""} {
      error "sta: no Liberty cell for $ref"
    }
    set cell_area($ref) [get_property $lib_cell area]
  }
  set path [split [get_full_name $cell] /]
  set unit [expr {[llength $path] > 1 ? [lindex $path 0] : $top}]
  if {![dict exists $units $unit]} {
    dict set units $unit {cells 0 area 0.0 flops 0 macros 0}
  }
  dict with units $unit {
    incr cells
    set area [expr {$area + $cell_area($ref)}]
    if {[string match fake* $ref]} {
      incr macros
    } elseif {[dict exists $registers [get_full_name $cell]]} {
      incr flops
    }
  }
}

out "$top at corner $corner, [expr {$routed ? {routed} : {synthesized}}]"
out ""
out [format "%-32s %9s %12s %8s %7s" unit cells "area (um2)" flops macros]
set total_cells 0
set total_area 0.0
set total_flops 0
set total_macros 0
foreach unit [lsort -dictionary [dict keys $units]] {
  dict with units $unit {
    out [format "%-32s %9d %12.1f %8d %7d" $unit $cells $area $flops $macros]
    incr total_cells $cells
    set total_area [expr {$total_area + $area}]
    incr total_flops $flops
    incr total_macros $macros
  }
}
out [format "%-32s %9d %12.1f %8d %7d" total $total_cells $total_area $total_flops \
  $total_macros]

# Port paths get groups of their own, so clk holds the internal paths
group_path -name input -from [all_inputs -no_clocks]
group_path -name output -to [all_outputs]

# Worst endpoints with start point and logic depth
proc path_rows {delay count args} {
  set rows {}
  set ends {}
  set path_ends [find_timing_paths -path_delay $delay -sort_by_slack \
    -group_path_count $count -endpoint_path_count 1 {*}$args]

  # A port to port path sits in both port groups
  foreach path_end $path_ends {
    set end [get_full_name [get_property $path_end endpoint]]
    if {[llength $rows] == $count || [dict exists $ends $end]} {
      continue
    }
    dict set ends $end 1
    set start [get_property $path_end startpoint]
    set start_cell [get_cells -quiet -of_objects $start]
    set depth 0
    foreach point [lrange [get_property $path_end points] 1 end] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] ne "output"} {
        continue
      }
      set cell [get_cells -quiet -of_objects $pin]
      if {$cell ne "" && $cell ne $start_cell} {
        incr depth
      }
    }
    lappend rows [list [get_property $path_end slack] $depth [get_full_name $start] $end]
  }
  return $rows
}

proc out_row {label row} {
  lassign $row slack depth start end
  out [format "%-9s %9.1f %5d  %s -> %s" $label $slack $depth $start $end]
}

set checks {max}
if {$routed} {
  lappend checks min
}
set failed 0
foreach delay $checks {
  set name [expr {$delay eq "max" ? "setup" : "hold"}]
  set rows [path_rows $delay $endpoint_count]
  if {[llength $rows] == 0} {
    error "sta: no constrained $name path"
  }
  set worst [lindex $rows 0 0]
  set failing {}
  foreach path_end [find_timing_paths -path_delay $delay -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1] {
    dict set failing [get_full_name [get_property $path_end endpoint]] 1
  }
  set violations [dict size $failing]
  if {$worst < 0} {
    set failed 1
  }
  out ""
  out [format "worst %s slack %.1f ps, %d failing endpoints" $name $worst $violations]
  out ""
  out [format "%-9s %9s %5s  %s" group slack depth "start point -> endpoint"]
  foreach group {clk input output} {
    foreach row [path_rows $delay 1 -path_group $group] {
      out_row $group $row
    }
  }
  out ""
  foreach row $rows {
    out_row "" $row
  }
}
close $report

foreach delay $checks {
  report_checks -path_delay $delay -fields {fanout cap slew} -digits 1 >> $::env(KGL_REPORT)
}
report_tns -digits 1 >> $::env(KGL_REPORT)

if {$routed && $failed} {
  error "sta: negative slack at corner $corner"
}
