set parameters [lassign $argv out_dir file_list top_file sdc_file threads stages_dir]
if {$sdc_file eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl OUT_DIR FILE_LIST TOP_FILE SDC \[THREADS \[STAGES_DIR \[NAME=VALUE ..\]\]\]"
  exit 2
}
if {$threads eq ""} {
  set threads 2
}
# the controller unless SYNTH_TOP and SYNTH_UNITS name another block
if {[info exists env(SYNTH_TOP)]} {
  set top $env(SYNTH_TOP)
} else {
  set top thb_syn_top
}

if {[info exists env(PLATFORM_DIR)]} {
  set platform_dir $env(PLATFORM_DIR)
} else {
  set platform_dir $env(FLOW_HOME)/platforms/asap7
}
set lib_dir $platform_dir/lib/NLDM

# slow corner, standard cells first since the first library sets the time unit
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz
  INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib
  SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}

# register-file macros, black boxes from their Liberty alone
foreach size {32x46 64x64 128x64} {
  read_liberty $lib_dir/fakeregfile_$size.lib
}

# the platform's barred cells
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

# sources
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file
foreach path $sources {
  if {[string match "*/models/*" $path]} {
    puts stderr "error: $path is a simulation model and must not be synthesized"
    exit 1
  }
}
set parameter_args {}
foreach parameter $parameters {
  lappend parameter_args -parameter $parameter
}
read_rtl -top $top {*}$parameter_args {*}$sources $top_file

# Unit borders are kept only to name the cells of each unit. Logic is still optimized across them
# and the netlist is written flat.
set_keep_hierarchy -all -across

read_sdc $sdc_file

# the stages guide the equivalence check of the netlist
if {$stages_dir ne "" && $stages_dir ne "-"} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

file mkdir $out_dir
write_netlist -flat -paths $out_dir/$top.v

# reports
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage -flat > $out_dir/cell_usage.txt
report_memories > $out_dir/memories.txt
report_check_types > $out_dir/design_rules.txt
report_checks -path_count 200 -slack_max 0 -format end > $out_dir/failing_endpoints.txt
report_checks -path_count 5 -format end > $out_dir/worst_paths.txt
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 1000 -format end \
  > $out_dir/port_paths.txt

proc read_lines {path} {
  set channel [open $path]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

proc estimate_slack {path} {
  set worst "none"
  foreach line [read_lines $path] {
    if {[regexp {^Path from .* slack (-?[0-9.]+)} $line -> slack]} {
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  return $worst
}

proc format_slack {value} {
  if {$value >= 1e29} {
    return "none"
  }
  return [format %.0f $value]
}

# failing endpoints grouped by register, bit and entry indexes dropped
proc family {name} {
  regsub {\$.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[]} name
  return $name
}

proc add_to_group {end start slack} {
  global groups
  if {![dict exists $groups $end]} {
    dict set groups $end [dict create count 0 worst 0.0 starts {}]
  }
  set group [dict get $groups $end]
  dict incr group count
  if {$slack < [dict get $group worst]} {
    dict set group worst $slack
  }
  set starts [dict get $group starts]
  dict incr starts $start
  dict set group starts $starts
  dict set groups $end $group
}
set groups [dict create]

if {[info exists env(SYNTH_UNITS)]} {
  set units $env(SYNTH_UNITS)
} else {
  set units {
    "front end"       u_top/u_fe/*
    "scheduler PC0"   {u_top/g_sched[0].u_sched/*}
    "scheduler PC1"   {u_top/g_sched[1].u_sched/*}
    "timing engine"   u_top/u_timing/*
    "refresh"         u_top/u_refresh/*
    "command path"    u_top/u_cmd_path/*
    "ECC"             u_top/u_ecc/*
    "registers"       u_top/u_regs/*
  }
}

# per unit figures, endpoints inside the unit
set all_cells [get_cells *]
set total_cells [llength $all_cells]
set total_area 0.0
set total_registers 0
set macros {}
foreach cell $all_cells {
  set total_area [expr {$total_area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    lappend macros [get_property $cell ref_name]
  } elseif {[string match "*\$_*" [get_name $cell]]} {
    incr total_registers
  }
}

set unit_rows {}
set total_failing 0
set unit_cells 0
set unit_area 0.0
set path_file $out_dir/unit_paths.txt
file delete $path_file
foreach {unit pattern} $units {
  set cells [get_cells -quiet $pattern]
  set area 0.0
  set registers 0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
    if {![get_property $cell is_macro] && [string match "*\$_*" [get_name $cell]]} {
      incr registers
    }
  }
  incr unit_cells [llength $cells]
  set unit_area [expr {$unit_area + $area}]

  set ends_file $out_dir/unit_ends.tmp
  report_checks -to $cells -path_count 100000 -slack_max 0 -format end > $ends_file
  set failing 0
  set unit_tns 0.0
  foreach line [read_lines $ends_file] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} {
      incr failing
      set unit_tns [expr {$unit_tns + $slack}]
      add_to_group [family $end] [family $start] $slack
    }
  }
  report_checks -to $cells -path_count 1 -format end > $ends_file
  set worst "none"
  set endpoint "-"
  foreach line [read_lines $ends_file] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> endpoint worst]} {
      break
    }
  }
  file delete $ends_file

  set channel [open $path_file a]
  puts $channel "### $unit"
  close $channel
  report_checks -to $cells -path_count 1 >> $path_file

  incr total_failing $failing
  lappend unit_rows [list $unit [llength $cells] $area $registers $worst $unit_tns $failing $endpoint]
}

set glue_cells [expr {$total_cells - $unit_cells}]
set glue_area [expr {$total_area - $unit_area}]

set rows {}
dict for {end group} $groups {
  set starts [dict get $group starts]
  set main [lindex [lsort -stride 2 -index 1 -integer -decreasing $starts] 0]
  lappend rows [list [dict get $group worst] [dict get $group count] $end $main]
}
set channel [open $out_dir/failing_groups.txt w]
puts $channel [format "%9s %6s  %s" "worst ps" count "endpoint <- most frequent startpoint"]
foreach row [lsort -real -index 0 $rows] {
  lassign $row worst count end main
  puts $channel [format "%9.0f %6d  %s <- %s" $worst $count $end $main]
}
close $channel

# summary
set estimate [estimate_slack $out_dir/estimate.txt]
set channel [open $out_dir/summary.txt w]
puts $channel "design                          $top"
puts $channel "library                         ASAP7 RVT, SS corner"
puts $channel "clock period (ps)               [get_property [get_clocks clk] period]"
puts $channel "slack with layout estimate (ps) $estimate"
puts $channel "worst setup slack (ps)          [format_slack [worst_slack -max]]"
puts $channel "total negative slack (ps)       [format %.0f [total_negative_slack -max]]"
puts $channel "failing endpoints               $total_failing"
puts $channel "cells                           $total_cells"
puts $channel "area (um2)                      [format %.1f $total_area]"
puts $channel "registers                       $total_registers"
set macro_counts {}
foreach name [lsort -unique $macros] {
  lappend macro_counts "[llength [lsearch -all $macros $name]] x $name"
}
puts $channel "macros                          [join $macro_counts {, }]"
set port_paths 0
foreach line [read_lines $out_dir/port_paths.txt] {
  if {[string match "Endpoint *" $line]} {
    incr port_paths
  }
}
puts $channel "input to output paths           $port_paths"
puts $channel ""
puts $channel "five worst paths, startpoint -> endpoint and slack (ps)"
foreach line [read_lines $out_dir/worst_paths.txt] {
  if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} {
    puts $channel [format "  %s -> %s  %.0f" $start $end $slack]
  }
}
puts $channel ""
puts $channel "The layout estimate counts wires, the clock tree and the buffers that layout adds. The other"
puts $channel "slacks are static timing of this netlist with an ideal clock and no buffering, by endpoint unit."
puts $channel ""
puts $channel [format "%-15s %8s %10s %9s %9s %11s %8s  %s" \
  unit cells area registers "worst ps" "total ps" failing "worst endpoint"]
foreach row $unit_rows {
  lassign $row unit cells area registers worst tns failing endpoint
  if {$worst ne "none"} {
    set worst [format %.0f $worst]
  }
  puts $channel [format "%-15s %8d %10.1f %9d %9s %11.0f %8d  %s" \
    $unit $cells $area $registers $worst $tns $failing $endpoint]
}
puts $channel [format "%-15s %8d %10.1f" "top level" $glue_cells $glue_area]
close $channel
