`verilator_config
// Line coverage of the RTL only. Covergroups are kept, because
// coverage_off does not remove them.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
