# =============================================================================
# syn_top.tcl
# Synthesize and time one whole build at the slow corner
# =============================================================================
# usage: gatesyn tools/syn_top.tcl TOP OUTDIR THREADS

lassign $argv top out threads

set root    [expr {[info exists env(URN_ROOT)]
                   ? $env(URN_ROOT) : [file normalize [file dirname [info script]]/..]}]
set lib_dir [expr {[info exists env(ASAP7_LIB_DIR)]
                   ? $env(ASAP7_LIB_DIR) : "/opt/orfs/flow/platforms/asap7/lib/NLDM"}]
set macros  {fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64}
set start   [clock seconds]
set units   {}
file mkdir $out

# -----------------------------------------------------------------------------
# Libraries: slow corner, regular threshold, the flow's dont-use list
# -----------------------------------------------------------------------------

foreach f {SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz
           INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
           SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$f
}
foreach m $macros {
  read_liberty $lib_dir/$m.lib
}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  set_dont_use $pattern
}

# -----------------------------------------------------------------------------
# Sources from the build's file list, macros as black boxes
# -----------------------------------------------------------------------------

set files {}
set list  [open $root/rtl/$top.f r]
foreach line [split [read $list] "\n"] {
  set line [string trim [string map [list {${URN_ROOT}} $root] $line]]
  if {$line eq "" || [string match //* $line] || [string match +incdir+* $line]} {
    continue
  }
  lappend files $line
}
close $list

set read_options [list -top $top -include $root/rtl]
foreach m $macros {
  lappend read_options -blackbox $m
  lappend files $root/rtl/macros/$m.sv
}
read_rtl {*}$read_options {*}$files

# Every module stays in the netlist so that cells can be counted by unit, and
# logic is still optimised over the borders as in a flat build.
set_keep_hierarchy -all -across
set_design_rules -same_polarity
set_thread_count $threads

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

read_sdc $root/syn/urn_tdmr.sdc

# SYN_EFFORT and SYN_GOAL choose a longer build for speed; the defaults are
# the tool's medium effort and balanced goal
set build_options {}
if {[info exists env(SYN_EFFORT)] && $env(SYN_EFFORT) ne ""} {
  lappend build_options -effort $env(SYN_EFFORT)
}
if {[info exists env(SYN_GOAL)] && $env(SYN_GOAL) ne ""} {
  lappend build_options -goal $env(SYN_GOAL)
}
synthesize {*}$build_options

write_netlist $out/$top.syn.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results                         > $out/results.rpt
report_cell_usage                      > $out/cells.rpt
report_estimate -path_count 4          > $out/estimate.rpt
report_checks -path_count 5            > $out/paths.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out/ends.rpt

# Unit of a cell: the instance below the core, generate prefix dropped
proc unit_of {name} {
  set parts [split $name /]
  if {[lindex $parts 0] ne "u_core"} {
    return "(top)"
  }
  if {[llength $parts] < 3} {
    return "(core)"
  }
  regsub {^.*\.} [lindex $parts 1] {} unit
  return $unit
}

# cells, registers, macros and area by unit
foreach cell [get_cells -hierarchical *] {
  set unit [unit_of [get_full_name $cell]]
  set kind [get_property $cell ref_name]
  if {![dict exists $units $unit]} {
    dict set units $unit {0 0 0 0.0}
  }
  lassign [dict get $units $unit] cells registers memories area
  incr cells
  incr registers [string match DFF* $kind]
  incr memories  [string match fake* $kind]
  set area [expr {$area + [get_property $cell area]}]
  dict set units $unit [list $cells $registers $memories $area]
}

# failing endpoints by the unit that launches and the unit that captures
set crossings {}
set in [open $out/ends.rpt r]
foreach line [split [read $in] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack from]} {
    continue
  }
  set key "[unit_of $from] -> [unit_of $end]"
  if {![dict exists $crossings $key]} {
    dict set crossings $key [list 0 $slack $from $end]
  }
  lassign [dict get $crossings $key] count worst worst_from worst_end
  incr count
  if {$slack < $worst} {
    lassign [list $slack $from $end] worst worst_from worst_end
  }
  dict set crossings $key [list $count $worst $worst_from $worst_end]
}
close $in

set rows {}
dict for {unit figures} $units {
  lappend rows [list $unit {*}$figures]
}
set report [open $out/units.rpt w]
puts $report [format "%-12s %9s %9s %6s %10s" unit cells registers macros area]
foreach row [lsort -integer -decreasing -index 1 $rows] {
  puts $report [format "%-12s %9d %9d %6d %10.1f" {*}$row]
}

set rows {}
dict for {key figures} $crossings {
  lappend rows [list $key {*}$figures]
}
puts $report ""
puts $report [format "%-28s %9s %9s  %s" "launch -> capture" endpoints "worst ps" "worst path"]
foreach row [lsort -real -increasing -index 2 $rows] {
  lassign $row key count worst from end
  puts $report [format "%-28s %9d %9.1f  %s -> %s" $key $count $worst $from $end]
}
puts $report ""
puts $report "wall time [expr {[clock seconds] - $start}] s"
close $report
