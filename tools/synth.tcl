# Synthesis and timing of one build

# Read the arguments
set settings [dict create top clb_top threads 1 effort medium out "" sdc "" files "" stages ""]
set parameters {}
foreach word $argv {
  if {[regexp {^-G([A-Za-z_][A-Za-z0-9_]*)=(.+)$} $word -> name value]} {
    lappend parameters "$name=$value"
  } elseif {[regexp {^([a-z]+)=(.*)$} $word -> key value] && [dict exists $settings $key]} {
    dict set settings $key $value
  } else {
    puts stderr "synth: unknown word '$word'"
    exit 2
  }
}
foreach key {out sdc files} {
  if {[dict get $settings $key] eq ""} {
    puts stderr "synth: $key= is missing"
    exit 2
  }
}
set top [dict get $settings top]
set out_dir [dict get $settings out]
file mkdir $out_dir

# Platform
if {[info exists env(FLOW_HOME)]} {
  set platform_dir $env(FLOW_HOME)/platforms/asap7
} else {
  set platform_dir /opt/orfs/flow/platforms/asap7
}
set lib_dir $platform_dir/lib/NLDM
set lef_dir $platform_dir/lef

# Read the slow-corner RVT cells, then the RAM macro, whose time unit must not come first
puts "synth: reading the ASAP7 slow-corner libraries"
read_liberty [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
read_liberty $lib_dir/fakeram7_64x256.lib

# Read the wires of the process
read_lef [list \
  $lef_dir/asap7_tech_1x_201209.lef \
  $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef \
  $lef_dir/fakeram7_64x256.lef]
flow_source $platform_dir/setRC.tcl

# Bar the cells that the platform keeps out of layout
set_dont_use [list *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*]

# Read the file list
set sources {}
set list_file [open [dict get $settings files] r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {(//|#).*$} $line ""]]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_file

# Name the design
set rtl_options [list -top $top]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
puts "synth: top $top, parameters [expr {[llength $parameters] ? [join $parameters { }] : {default}}]"
read_rtl {*}$rtl_options $sources

# Settings
set_thread_count [dict get $settings threads]
set_design_rules -same_polarity
set_reset_inputs i_rst_n

# Build with 5% of margin between registers for what layout loses, here only and not in the SDC
set_layout_estimate -figures {derate 0.05}

# Constraints
puts "synth: reading [dict get $settings sdc]"
read_sdc [dict get $settings sdc]

# Build
puts "synth: synthesizing at effort [dict get $settings effort]"
set synth_options [list -effort [dict get $settings effort]]
if {[dict get $settings stages] ne ""} {
  lappend synth_options -stages [dict get $settings stages]
}
synthesize {*}$synth_options

# Write reports
puts "synth: writing the netlist and reports to $out_dir"
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 10 -digits 1 -format end > $out_dir/paths.txt
report_checks -path_count 10 -digits 1 > $out_dir/paths_full.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types > $out_dir/check_types.txt
report_memories > $out_dir/memories.txt

# Read one report back, refusing a missing or empty one
proc read_report {path} {
  if {![file exists $path] || [file size $path] == 0} {
    puts stderr "synth: report $path is missing or empty"
    exit 1
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Take one figure from a report, refusing a report without it
proc find_figure {text pattern what} {
  if {![regexp -line $pattern $text -> value]} {
    puts stderr "synth: the report has no $what"
    exit 1
  }
  return $value
}

# Check the sections
if {![file exists $out_dir/$top.v] || [file size $out_dir/$top.v] == 0} {
  puts stderr "synth: no netlist was written"
  exit 1
}
set results [read_report $out_dir/results.txt]
set cells [find_figure $results {^cells (\d+)$} "cell count"]
set registers [find_figure $results {^registers (\d+)$} "register count"]
set area [find_figure $results {^area ([-0-9.]+)$} "area"]
set ideal_slack [find_figure $results {^worst slack ([-0-9.]+|none)$} "worst slack"]
set ideal_tns [find_figure $results {^total negative slack ([-0-9.]+)$} "total negative slack"]

set usage [read_report $out_dir/cells.txt]
set macros 0
regexp -line {^\s*(\d+)\s+[0-9.]+\s+fakeram7_64x256$} $usage -> macros

set estimate [read_report $out_dir/estimate.txt]
set estimate_slack ""
foreach {-> slack} [regexp -all -inline -line {^Path from .*, slack ([-0-9.]+)$} $estimate] {
  if {$estimate_slack eq "" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
if {$estimate_slack eq ""} {
  puts stderr "synth: the layout estimate has no path"
  exit 1
}

set paths [read_report $out_dir/paths.txt]
set path_lines [regexp -all -inline -line {^Endpoint .*$} $paths]
if {[llength $path_lines] == 0} {
  puts stderr "synth: the path report lists no endpoint"
  exit 1
}
read_report $out_dir/paths_full.txt

# Print the summary
proc ps {value} {
  if {[string is double -strict $value]} {
    return "[format %.1f $value] ps"
  }
  return $value
}
set summary [list \
  "top $top, parameters [expr {[llength $parameters] ? [join $parameters { }] : {default}}]" \
  "worst setup slack [ps $estimate_slack] by the layout estimate" \
  "worst setup slack [ps $ideal_slack] by ideal clocks, total negative slack [ps $ideal_tns]" \
  "cells $cells, of which $registers registers and $macros RAM macros" \
  "area [format %.1f $area] um2" \
  "ten worst paths:"]
foreach line $path_lines {
  lappend summary "  $line"
}
set channel [open $out_dir/summary.txt w]
puts $channel [join $summary "\n"]
close $channel

puts ""
foreach line $summary {
  puts "synth: $line"
}
