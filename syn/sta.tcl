# =============================================================================
# sta.tcl : post-synthesis timing at the slow corner and its margin check
# =============================================================================

set platform $env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram7_256x256.lib
read_liberty $platform/lib/NLDM/fakeram7_256x32.lib
read_liberty $platform/lib/NLDM/fakeregfile_128x64.lib

foreach netlist $env(NETLISTS) {
  read_verilog $netlist
}
link_design $env(DESIGN_NAME)
read_sdc $env(PROJECT_ROOT)/syn/constraint.sdc

# =============================================================================
# Margin and the units laid out clean
# =============================================================================

# Every endpoint outside a unit laid out clean must keep this much setup slack
# at the slow corner, because placement and routing take slack that synthesis
# cannot see. It is the largest loss from synthesis to a finished layout
# measured on unchanged RTL, rounded up to 10 ps: dtq_trellis_ts lost 540.8
# ps (+777.9 ps before placement, +237.1 ps laid out on 60266ea), ahead of
# dtq_dequant with 514.8 ps (+821.1 ps alone in synthesis on 388568b, +306.3
# ps laid out on c65cc48). make pnr-report gives the loss of every layout.
set margin_ps 550

set endpoints 200000
if {[info exists env(STA_ENDPOINTS)]} {
  set endpoints $env(STA_ENDPOINTS)
}

# Rows are kept as instance-path prefixes relative to the design timed here.
# A row whose module chain does not hold the design does not apply, and a
# row that ends in the design itself covers all of it.
set problems {}
set clean_prefixes {}
set list_file $env(PROJECT_ROOT)/syn/laid_out_clean.txt
if {[catch {open $list_file} list_chan]} {
  lappend problems "laid-out list unreadable: $list_file"
} else {
  set row_count 0
  foreach line [split [read $list_chan] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    set fields [regexp -all -inline {\S+} $line]
    lassign $fields path modules commit
    set names [split $path /]
    set cells [split $modules /]
    if {[llength $fields] != 3 || [llength $names] != [llength $cells]
        || ![regexp {^[0-9a-f]{7,40}$} $commit]} {
      lappend problems "unparsed row in laid_out_clean.txt: $line"
      continue
    }
    incr row_count
    if {$env(DESIGN_NAME) eq "dtq_top"} {
      lappend clean_prefixes $path
    } elseif {[set level [lsearch -exact $cells $env(DESIGN_NAME)]] >= 0} {
      lappend clean_prefixes [join [lrange $names [expr {$level + 1}] end] /]
    }
  }
  close $list_chan
  set shown {}
  foreach prefix $clean_prefixes {
    lappend shown [expr {$prefix eq "" ? "(whole design)" : $prefix}]
  }
  puts "laid out clean: $row_count rows, [llength $shown] inside $env(DESIGN_NAME): [join $shown {, }]"
}

# The u_ names along an endpoint's instance path, flattened levels included
proc unit_path {pin} {
  set names {}
  foreach part [split [file dirname $pin] /.] {
    if {[string match u_* $part]} {
      lappend names $part
    }
  }
  return [join $names /]
}

proc laid_out_clean {path prefixes} {
  foreach prefix $prefixes {
    if {$prefix eq "" || $path eq $prefix || [string match $prefix/* $path]} {
      return 1
    }
  }
  return 0
}

# =============================================================================
# Reports
# =============================================================================

# Worst path in full, then the worst endpoints of each path group. The
# asynchronous group holds the recovery and removal checks of the reset tree,
# which the flow builds only after placement, so it is reported apart from
# the units and left out of the check.
report_checks -path_delay max -path_group core_clock -format full_clock_expanded -digits 1
report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -format end -digits 1

# =============================================================================
# Setup of every endpoint
# =============================================================================

# The worst STA_ENDPOINTS endpoints of each path group, worst first. A unit's
# name is the first u_ name of the endpoint's path, and for a lane the lane's
# unit under it, lanes folded together. A unit missing from the table has no
# endpoint among them, so its slack is above the last one printed. Failing
# endpoints are grouped by their whole path of u_ names, as the list is.
set worst [dict create]
set failing [dict create]
set group_count [dict create]
set group_last [dict create]
set setup_worst ""
set recovery_worst ""
foreach path_end [find_timing_paths -path_delay max -group_path_count $endpoints \
                    -endpoint_path_count 1 -sort_by_slack] {
  set pin [get_full_name [$path_end pin]]
  set slack [expr {[$path_end slack] * 1e12}]
  set role [$path_end check_role]
  if {$role eq "recovery"} {
    if {$recovery_worst eq ""} {
      set recovery_worst [list $slack $pin]
    }
    continue
  }
  if {[$path_end is_path_delay]} {
    set group "path delay"
  } elseif {[string match "clock gating*" $role]} {
    set group "gated clock"
  } else {
    set group clock
  }
  dict incr group_count $group
  dict set group_last $group $slack
  if {$setup_worst eq ""} {
    set setup_worst [list $slack $pin]
  }

  set path [unit_path $pin]
  set names [split $path /]
  if {[file dirname $pin] eq "."} {
    set unit (ports)
  } elseif {$path eq ""} {
    set unit (top)
  } elseif {[lindex $names 0] eq "u_lane" && [llength $names] > 1} {
    set unit u_lane/[lindex $names 1]
  } else {
    set unit [lindex $names 0]
  }
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack $pin]
  }

  set clean [laid_out_clean $path $clean_prefixes]
  if {$slack < 0 || (!$clean && $slack < $margin_ps)} {
    set limit [expr {$clean ? 0 : $margin_ps}]
    set key [list [expr {$path eq "" ? $unit : $path}] $limit]
    if {[dict exists $failing $key]} {
      dict set failing $key [lreplace [dict get $failing $key] 2 2 \
                               [expr {[lindex [dict get $failing $key] 2] + 1}]]
    } else {
      dict set failing $key [list $slack $pin 1]
    }
  }
}
foreach unit [lsort [dict keys $worst]] {
  lassign [dict get $worst $unit] slack pin
  puts [format "unit %-34s %8.1f ps  %s" $unit $slack $pin]
}

# An endpoint past the last one found may still be below the margin
dict for {group count} $group_count {
  set last [dict get $group_last $group]
  if {$count >= $endpoints && $last < $margin_ps} {
    lappend problems [format "%s group: the %d endpoints found end at %.1f ps, below the\
                              margin, so raise STA_ENDPOINTS" $group $count $last]
  } elseif {$count >= $endpoints} {
    puts [format "unit (others)                            above %.1f ps" $last]
  }
}
if {$setup_worst eq ""} {
  lappend problems "no setup path found"
} else {
  puts [format "%-8s %8.1f ps  %s" setup {*}$setup_worst]
}
if {$recovery_worst ne ""} {
  puts [format "%-8s %8.1f ps  %s (reset tree not built, not checked)" recovery {*}$recovery_worst]
}

# =============================================================================
# Hold
# =============================================================================

# Removal checks are left out as recovery is: the reset pins take their hold
# buffers from the flow's repair after placement.
set hold_worst ""
set removal_worst ""
foreach path_end [find_timing_paths -path_delay min -group_path_count 1 -endpoint_path_count 1 \
                    -sort_by_slack] {
  set pin [get_full_name [$path_end pin]]
  set slack [expr {[$path_end slack] * 1e12}]
  if {[$path_end check_role] eq "removal"} {
    if {$removal_worst eq ""} {
      set removal_worst [list $slack $pin]
    }
  } elseif {$hold_worst eq ""} {
    set hold_worst [list $slack $pin]
  }
}
if {$hold_worst eq ""} {
  lappend problems "no hold path found"
} else {
  puts [format "%-8s %8.1f ps  %s" hold {*}$hold_worst]
  if {[lindex $hold_worst 0] < 0} {
    lappend problems [format "hold %.1f ps at %s" {*}$hold_worst]
  }
}
if {$removal_worst ne ""} {
  puts [format "%-8s %8.1f ps  %s (reset tree not built, not checked)" removal {*}$removal_worst]
}


# =============================================================================
# Verdict
# =============================================================================

dict for {key value} $failing {
  lassign $key unit limit
  lassign $value slack pin count
  puts [format "fail %-40s %8.1f ps  %s (%d endpoints below %s ps)" $unit $slack $pin \
          $count $limit]
}
foreach problem $problems {
  puts "fail $problem"
}
if {[dict size $failing] || [llength $problems]} {
  puts "check FAIL: margin $margin_ps ps outside the units laid out clean, 0 ps inside"
  exit 1
}
puts "check PASS: margin $margin_ps ps outside the units laid out clean, 0 ps inside"
