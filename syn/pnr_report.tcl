# Routed block figures per corner, written to layout.txt in the work folder
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]

# cells without fill, tap and other physical-only masters
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
}

# nets that should carry a wire but have none
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set die [$block getDieArea]
set width [ord::dbu_to_microns [$die dx]]
set height [ord::dbu_to_microns [$die dy]]

# router violations left in the final report
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc 0
if {[file exists $drc_file]} {
  set file [open $drc_file]
  foreach line [split [read $file] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc
    }
  }
  close $file
}

set lines {}
lappend lines "block $::env(DESIGN_NAME)"
lappend lines "cells $cells"
lappend lines [format "die %.2f x %.2f um (%.1f um2)" $width $height [expr {$width * $height}]]
lappend lines "unrouted_nets $unrouted"
lappend lines "drc_violations $drc"
foreach corner {WC BC} {
  lappend lines [format "%s setup_ws %.1f ps" $corner [worst_slack -max -corner $corner]]
  lappend lines [format "%s hold_ws %.1f ps" $corner [worst_slack -min -corner $corner]]
  lappend lines [format "%s setup_tns %.1f ps" $corner [total_negative_slack -max -corner $corner]]
  lappend lines [format "%s hold_tns %.1f ps" $corner [total_negative_slack -min -corner $corner]]
}

set file [open $::env(WORK_HOME)/layout.txt w]
puts $file [join $lines "\n"]
close $file
puts [join $lines "\n"]
