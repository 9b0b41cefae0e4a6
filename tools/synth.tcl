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
    regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack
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

set summary {}
lappend summary "$top: $cells cells, $flops flops, $latches latches"
lassign [path_figures $out_dir/worst_path.rpt] start end arrival slack
lappend summary "worst path: slack $slack ps, arrival $arrival ps, $start -> $end"
if {$have_loop} {
  lassign [path_figures $out_dir/loop_path.rpt] start end arrival slack
  if {$arrival eq ""} {
    lappend summary "wakeup-select loop: no path found"
  } else {
    lappend summary "wakeup-select loop: arrival $arrival ps, slack $slack ps, $start -> $end"
  }
}
set missing_path 0
foreach {name from through to} $paths {
  lassign [path_figures $out_dir/path_$name.rpt] start end arrival slack
  if {$arrival eq ""} {
    lappend summary "path $name: no path found"
    set missing_path 1
  } else {
    lappend summary "path $name: arrival $arrival ps, slack $slack ps, $start -> $end"
  }
}
set file [open $out_dir/summary.txt w]
puts $file [join $summary "\n"]
close $file
puts [join $summary "\n"]
if {$have_loop && $arrival eq ""} {
  exit 1
}
if {$missing_path} {
  exit 1
}
