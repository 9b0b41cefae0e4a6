# Synthesis of one top from a file list, with cell and timing reports
lassign $argv top file_list sdc out_dir threads libs dont_use keep loop_from loop_through params stages paths

# libraries
foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

# sources from the file list
set includes {}
set files {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq ""} {
    continue
  }
  if {[string match +incdir+* $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend files $line
  }
}
close $list_file

set read_options [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach param $params {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$files

# The loop report needs the wakeup and select modules kept as their own cells.
if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}
set_reset_inputs rst_n
set_thread_count $threads
link_design $top
read_sdc $sdc

# The inner stages guide the equivalence check of the netlist.
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# reports
report_cell_usage -flat > $out_dir/cells.rpt
report_checks -path_count 20 -format end > $out_dir/endpoints.rpt
report_checks > $out_dir/worst_path.rpt
set have_loop [expr {$loop_from ne ""}]
if {$have_loop} {
  report_checks -from [get_cells $loop_from] -through [get_cells $loop_through] \
    -to [get_cells $loop_from] > $out_dir/loop_path.rpt
}

# Named paths, each as name, start cells or input ports, through cells and
# end cells
foreach {name from through to} $paths {
  set starts [get_cells -quiet $from]
  if {[llength $starts] == 0} {
    set starts [get_ports $from]
  }
  report_checks -from $starts -through [get_cells $through] \
    -to [get_cells $to] > $out_dir/path_$name.rpt
}

# summary
proc path_figures {report} {
  set slack ""
  set arrival ""
  set start ""
  set end ""
  set file [open $report]
  foreach line [split [read $file] "\n"] {
    regexp {^Endpoint ([^,\s]+)} $line -> end
    regexp {^Endpoint [^,]+, slack (\S+)} $line -> slack
    regexp {^Startpoint (\S+),} $line -> start
    regexp {^\s+(\S+)\s+arrival at} $line -> arrival
  }
  close $file
  return [list $start $end $arrival $slack]
}

set cells 0
set flops 0
set latches 0
set file [open $out_dir/cells.rpt]
foreach line [split [read $file] "\n"] {
  if {[regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count]} {
    set cells $count
  } elseif {[regexp {^\s+(\d+)\s+\S+\s+(\S+)$} $line -> count cell]} {
    if {[string match DFF* $cell] || [string match SDF* $cell]} {
      incr flops $count
    } elseif {[string match DHL* $cell] || [string match DLL* $cell]} {
      incr latches $count
    }
  }
}
close $file

# Each path adds its summary line, and an error when it is missing, when its
# slack can't be read or when it misses the clock.
set summary {}
set errors {}
lappend summary "$top: $cells cells, $flops flops, $latches latches"

proc add_path {label report} {
  global summary errors
  lassign [path_figures $report] start end arrival slack
  if {$slack eq ""} {
    set slack unknown
  }
  if {$arrival eq ""} {
    lappend summary "$label: no path found"
    lappend errors "$label: no path found in $report"
    return
  }
  if {$label eq "worst path"} {
    lappend summary "$label: slack $slack ps, arrival $arrival ps, $start -> $end"
  } else {
    lappend summary "$label: arrival $arrival ps, slack $slack ps, $start -> $end"
  }
  if {![string is double -strict $slack]} {
    lappend errors "$label: no slack read from $report ($start -> $end)"
  } elseif {$slack < 0} {
    lappend errors "$label misses the clock: $start -> $end, slack $slack ps"
  }
}

add_path "worst path" $out_dir/worst_path.rpt
if {$have_loop} {
  add_path "wakeup-select loop" $out_dir/loop_path.rpt
}
foreach {name from through to} $paths {
  add_path "path $name" $out_dir/path_$name.rpt
}

set file [open $out_dir/summary.txt w]
puts $file [join $summary "\n"]
close $file
puts [join $summary "\n"]
foreach error $errors {
  puts stderr "synthesis failed: $error"
}
if {[llength $errors] > 0} {
  exit 1
}
