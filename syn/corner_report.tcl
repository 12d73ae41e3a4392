# =============================================================================
# corner_report.tcl : per-corner slack, reset release and unrouted nets
# =============================================================================

# Runs in the flow's final report step, after extraction, and writes
# 6_corners.rpt beside the flow's own reports for layout_report.py. Run alone
# (make pnr-corners), it loads the final database as that step does.
if {[ord::get_db_block] == "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

# The report is written whole at the end, so a failed run leaves none
set report_file [file join $::env(REPORTS_DIR) 6_corners.rpt]
file delete $report_file
set lines {}

# Worst slack at each corner
foreach name [get_scenes] {
  set scene [sta::find_scene $name]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    lappend lines [format "%-8s %-6s %.2f" $check $name $slack]
  }
}

# Reset release at each corner, none when the reset is not timed
foreach name [get_scenes] {
  foreach {check min_max} {recovery max removal min} {
    set path_end [lindex [find_timing_paths -path_group asynchronous -path_delay $min_max \
                            -scene $name] 0]
    if {$path_end eq "" || [$path_end check_role] ne $check} {
      lappend lines [format "%-8s %-6s none" $check $name]
      continue
    }
    set slack [sta::time_sta_ui [$path_end slack]]
    lappend lines [format "%-8s %-6s %.2f %s %s" $check $name $slack \
                 [get_full_name [get_property $path_end startpoint]] \
                 [get_full_name [$path_end pin]]]
  }
}

# Hold budget at the ports, from the constraints as the tool holds them: the
# largest minimum input delay and the largest minimum output delay, and the
# ports that have none. The top's reset port is false-pathed and has none.
set sdc_file [file join $::env(REPORTS_DIR) 6_corners.sdc]
write_sdc $sdc_file
set sdc [open $sdc_file]
set min_delay [dict create input {} output {}]
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^set_(input|output)_delay (-?[\d.]+) (.*)$} $line -> side delay rest]
      && ![regexp {(^| )-max( |$)} $rest]
      && ([regexp {\[get_ports \{([^\}]+)\}\]$} $rest -> port]
          || [regexp {\[get_ports (\S+)\]$} $rest -> port])} {
    dict set min_delay $side $port \
      [expr {[dict exists $min_delay $side $port]
             ? max($delay, [dict get $min_delay $side $port]) : $delay}]
  }
}
close $sdc
file delete $sdc_file
set unset 0
set largest [dict create]
foreach {side ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port_object $ports {
    set port [get_full_name $port_object]
    if {$::env(DESIGN_NAME) eq "dtq_top" && $port eq "rst_ni"} {
      continue
    }
    if {![dict exists $min_delay $side $port]} {
      incr unset
      continue
    }
    set delay [dict get $min_delay $side $port]
    if {![dict exists $largest $side] || $delay > [dict get $largest $side]} {
      dict set largest $side $delay
    }
  }
}
foreach side {input output} {
  if {[dict exists $largest $side]} {
    dict set largest $side [format %.2f [dict get $largest $side]]
  } else {
    dict set largest $side none
  }
}
lappend lines [format "budget   input_min %s output_min %s unset %d" \
             [dict get $largest input] [dict get $largest output] $unset]

# Signal nets with two or more terminals and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $terms > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
lappend lines "unrouted $unrouted"

set out [open $report_file w]
puts $out [join $lines "\n"]
close $out
puts "corner report: $report_file"
