current_design thn_top

# CLOCKS
# ASAP7 timing is in picoseconds.
create_clock -name core_clk -period 1739 [get_ports i_clk]
create_clock -name apb_clk -period 5000 [get_ports i_pclk]

# The APB bridge moves one access at a time through thn_sync request and
# acknowledge flops, and holds address and data stable while they cross, so
# no path between the two clocks is timed.
set_clock_groups -asynchronous -group {core_clk} -group {apb_clk}

# PORT GROUPS
set apb_port_names {
  i_presetn i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot
  o_pready o_prdata o_pslverr
}

proc thn_split_ports {ports names} {
  set matched {}
  set others {}
  foreach port $ports {
    set base [regsub {\[.*$} [get_name $port] {}]
    if {[lsearch -exact $names $base] >= 0} {
      lappend matched $port
    } else {
      lappend others $port
    }
  }
  return [list $matched $others]
}

lassign [thn_split_ports [all_inputs -no_clocks] $apb_port_names] apb_inputs core_inputs
lassign [thn_split_ports [all_outputs] $apb_port_names] apb_outputs core_outputs

# PORT DELAYS
# Every port gets a fifth of its period as the maximum external delay. The
# minimum input delay stands for the shortest path in the neighbouring block
# and the minimum output delay for its hold requirement.
foreach {clock inputs outputs} [list \
    core_clk $core_inputs $core_outputs \
    apb_clk $apb_inputs $apb_outputs] {
  set period [get_property [get_clocks $clock] period]
  set_input_delay -max [expr {0.20 * $period}] -clock $clock $inputs
  set_input_delay -min [expr {0.05 * $period}] -clock $clock $inputs
  set_output_delay -max [expr {0.20 * $period}] -clock $clock $outputs
  set_output_delay -min [expr {-0.02 * $period}] -clock $clock $outputs
}
