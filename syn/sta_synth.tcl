# Setup timing of the synthesized netlist at the slow corner, before placement.
# Clocks are ideal and wires have no load, so the figure bounds logic depth only.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram7_256x256.lib
read_liberty $platform/lib/NLDM/fakeram7_128x64.lib
read_verilog $::env(THN_NETLIST)
link_design $::env(THN_UNIT)
read_sdc $::env(THN_SDC)

# Reset paths are timed only after layout, because the reset nets have no buffers before placement.
set reset_sources [get_ports -quiet {i_rst_n i_aon_rst_n i_presetn}]
foreach cell [get_cells -quiet -hierarchical *stage_r*] {
  if {[string match *rst_sync* [get_full_name $cell]]} {
    lappend reset_sources $cell
  }
}
set_false_path -from $reset_sources

report_checks -path_delay max -group_path_count 3 -digits 1
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 \
  -slack_max 150 -format end -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
