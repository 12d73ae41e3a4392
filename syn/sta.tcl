# =============================================================================
# sta.tcl : post-synthesis timing at the slow corner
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

# Worst path in full, then the worst endpoints of each path group. The
# asynchronous group holds the recovery checks of the reset tree, which the
# flow builds only after placement, so it is reported apart from the units.
report_checks -path_delay max -path_group core_clock -format full_clock_expanded -digits 1
report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -format end -digits 1

# Worst setup slack of every unit, reset pins left out: the first instance name of the endpoint's
# path (u_*), and for a lane the lane's unit under it, lanes folded together
# A unit missing from the list has no endpoint among the worst STA_ENDPOINTS,
# so its slack is above the last one printed.
set endpoints 200000
if {[info exists env(STA_ENDPOINTS)]} {
  set endpoints $env(STA_ENDPOINTS)
}
set worst [dict create]
set last_slack 0.0
foreach path_end [find_timing_paths -path_delay max -group_path_count $endpoints \
                    -endpoint_path_count 1 -sort_by_slack] {
  set pin [get_full_name [$path_end pin]]
  if {[regexp {/(SETN|RESETN)$} $pin]} {
    continue
  }
  set names [regexp -all -inline {u_[A-Za-z0-9_]+} [file dirname $pin]]
  if {[llength $names] == 0} {
    set unit (top)
  } elseif {[lindex $names 0] eq "u_lane" && [llength $names] > 1} {
    set unit u_lane/[lindex $names 1]
  } else {
    set unit [lindex $names 0]
  }
  if {[file dirname $pin] eq "."} {
    set unit (ports)
  }
  set slack [$path_end slack]
  set last_slack $slack
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack $pin]
  }
}
foreach unit [lsort [dict keys $worst]] {
  lassign [dict get $worst $unit] slack pin
  puts [format "unit %-34s %8.1f ps  %s" $unit [expr {$slack * 1e12}] $pin]
}

puts [format "unit (others)                            above %.1f ps" [expr {$last_slack * 1e12}]]

report_wns -digits 1
report_tns -digits 1
report_worst_slack -min -digits 1
