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

read_verilog $env(NETLIST)
link_design $env(DESIGN_NAME)
read_sdc $env(PROJECT_ROOT)/syn/constraint.sdc

report_checks -path_delay max -group_path_count 10 -format full_clock_expanded -digits 1
report_checks -path_delay min -group_path_count 3 -digits 1
report_wns -digits 1
report_tns -digits 1
