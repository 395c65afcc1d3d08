# =============================================================================
# syn_stages.tcl
# Synthesize one unit and list its paths by estimate
# =============================================================================
# usage: gatesyn tools/syn_stages.tcl TOP OUTDIR PERIOD THREADS [STAGE=PINS ...]

lassign $argv top out period threads
set stages [lrange $argv 4 end]

set root    [expr {[info exists env(URN_ROOT)]
                   ? $env(URN_ROOT) : [file normalize [file dirname [info script]]/..]}]
set lib_dir [expr {[info exists env(ASAP7_LIB_DIR)]
                   ? $env(ASAP7_LIB_DIR) : "/opt/orfs/flow/platforms/asap7/lib/NLDM"}]
set macros  {fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64}
file mkdir $out

# -----------------------------------------------------------------------------
# Libraries and sources as for make syn-unit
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

set files [list $root/rtl/urn_tdmr_pkg.sv $root/rtl/urn_farrow_coef_pkg.sv]
foreach f [lsort [glob $root/rtl/urn_*.sv]] {
  if {![regexp {_pkg\.sv$|urn_tdmr_core\.sv$|urn_tdmr[23]\.sv$} $f]} {
    lappend files $f
  }
}
set read_options [list -top $top -include $root/rtl]
foreach m $macros {
  lappend read_options -blackbox $m
}
read_rtl {*}$read_options {*}$files
set_design_rules -same_polarity
set_thread_count $threads

# -----------------------------------------------------------------------------
# Build at the given period, port delays kept from the constraints
# -----------------------------------------------------------------------------

read_sdc $root/syn/urn_tdmr.sdc
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]
synthesize

report_results              > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# worst unrepaired slack into the registers of each stage
set summary [open $out/stages.rpt w]
foreach stage $stages {
  lassign [split $stage =] name patterns
  set pins {}
  foreach pattern [split $patterns ,] {
    lappend pins {*}[get_pins -quiet $pattern]
  }
  if {[llength $pins] == 0} {
    puts $summary [format "%-12s %10s" $name none]
    continue
  }
  report_checks -to $pins -path_count 1 -format end > $out/stage_$name.rpt
  set text [read [set f [open $out/stage_$name.rpt r]]]
  close $f
  regexp {slack (-?[0-9.]+)} $text -> slack
  puts $summary [format "%-12s %10.1f %8d" $name $slack [llength $pins]]
}
close $summary
