# Setup timing of the synthesized netlist at the slow corner, before placement.
# Clocks are ideal and wires have no load, so the figure bounds logic depth only.
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
read_liberty $platform/lib/NLDM/fakeram7_256x256.lib
read_liberty $platform/lib/NLDM/fakeram7_128x64.lib
read_verilog $::env(THN_NETLIST)
link_design thn_top
read_sdc $::env(THN_SDC)
report_checks -path_delay max -group_path_count 3 -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
