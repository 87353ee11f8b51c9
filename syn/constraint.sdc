# CLOCKS
# ASAP7 timing is in picoseconds. The same constraints serve thn_top and every
# unit laid out on its own, so each clock is created only where its port exists.
#
# The real clocks carry THN_TREE_LATENCY from the config as ideal latency
# until clock tree synthesis propagates them. The virtual clocks carry it as
# source latency and time the ports of a clock without a register (see PORT
# DELAYS). Timed against a zero-latency edge, every registered input failed
# hold by the whole tree latency.
set tree_latency 40
if {[info exists ::env(THN_TREE_LATENCY)]} {
  set tree_latency $::env(THN_TREE_LATENCY)
}
set core_clock_port [get_ports -quiet i_clk]
set apb_clock_port [get_ports -quiet i_pclk]
set clocks {}
if {[llength $core_clock_port] > 0} {
  create_clock -name core_clk -period 1739 $core_clock_port
  create_clock -name core_io -period 1739
  set_clock_latency $tree_latency [get_clocks core_clk]
  set_clock_latency -source $tree_latency [get_clocks core_io]
  lappend clocks core_clk
}
if {[llength $apb_clock_port] > 0} {
  create_clock -name apb_clk -period 5000 $apb_clock_port
  create_clock -name apb_io -period 5000
  set_clock_latency $tree_latency [get_clocks apb_clk]
  set_clock_latency -source $tree_latency [get_clocks apb_io]
  lappend clocks apb_clk
}

# PORT GROUPS
# A unit with one clock times every port on it. Where both clocks exist, the
# APB4 ports belong to the APB clock and all others to the core clock.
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

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
if {$clocks == {apb_clk}} {
  set port_groups [list apb_io $inputs $outputs]
} elseif {$clocks == {core_clk}} {
  set port_groups [list core_io $inputs $outputs]
} else {
  lassign [thn_split_ports $inputs $apb_port_names] apb_inputs core_inputs
  lassign [thn_split_ports $outputs $apb_port_names] apb_outputs core_outputs
  set port_groups [list core_io $core_inputs $core_outputs \
                       apb_io $apb_inputs $apb_outputs]
}

# PORT DELAYS
# A path between two partitions is timed in two halves, in the sender up to
# its output port and in the receiver from its input port. The output and
# input delays add up to the period and the parent's wire budget, so two
# leaves that each meet their ports also meet the path between them. The
# parent keeps a tenth of the period for its wires, buffers and own logic
# between the children, which is an assumption until a parent is laid out.
# Inputs get the smaller share, because the leaves reach more logic from
# their inputs than towards their outputs, most of which leave a register.
# With 45% in and 65% out every partition met its ports after synthesis,
# which 40% and 50% did not.
# A combinational path from an input to an output cannot meet this budget.
#
# The minimum input delay is the hold margin that every sender guarantees by
# its minimum output delay, and no more. The margin is 35 ps (2% of the core
# period) on both clocks, because it stands for a flop and a short wire, not
# for a share of the period. As 2% of the APB period it was 100 ps, and the
# APB outputs of thn_regs failed hold by 3.7 ps at the fast corner after
# routing, behind two hold buffers each.
#
# Each delay is taken from the clock at the clock pin of one register of the
# partition (the first by name), not from the virtual clock, so that the
# neighbour's tree latency is the tree latency measured here, at each corner.
# This assumes that the parent balances the trees of its children. One fixed
# figure for every corner failed input hold in thn_cmp and thn_apply_ovr,
# whose slow trees are later than the figure by more than the minimum input
# delay, and a higher figure would fail output hold at the fast corner.
#
# Before the tree is built the outputs are timed against the ideal
# THN_TREE_LATENCY at that pin, while the inputs are launched without it, so
# their setup is easier by that figure until then. A clock without a register
# keeps its virtual clock.
set wire_share 0.10
set input_share 0.45
set output_share [expr {1.0 + $wire_share - $input_share}]
set hold_margin 35

# The ports of thn_top face the SoC, not a partition. Its flops are taken to
# lie within a fifth of the period of the ports, so each port of thn_top keeps
# a fifth of the period as its external delay both ways. The paths that
# thn_top passes through from the training grant to the frame outputs and the
# clock enables would fail any pair of figures that composes.
if {[current_design] eq "thn_top"} {
  set input_share 0.20
  set output_share 0.20
}

proc thn_reference_pin {clock} {
  set pins {}
  foreach pin [all_registers -clock [get_clocks $clock] -clock_pins] {
    lappend pins [get_full_name $pin]
  }
  return [lindex [lsort $pins] 0]
}

foreach {clock group_inputs group_outputs} $port_groups {
  set period [get_property [get_clocks $clock] period]
  set reference {}
  set real_clock [dict get {core_io core_clk apb_io apb_clk} $clock]
  set pin [thn_reference_pin $real_clock]
  if {$pin ne {}} {
    set clock $real_clock
    set reference [list -reference_pin [get_pins $pin]]
  }
  set_input_delay -max [expr {$input_share * $period}] -clock $clock {*}$reference $group_inputs
  set_input_delay -min $hold_margin -clock $clock {*}$reference $group_inputs
  set_output_delay -max [expr {$output_share * $period}] -clock $clock {*}$reference $group_outputs
  set_output_delay -min [expr {-$hold_margin}] -clock $clock {*}$reference $group_outputs
}

# DRIVE AND LOAD
# A neighbour drives each input through a buffer of typical strength. Each
# output carries a fanout of four, four A pins of BUFx2_ASAP7_75t_R at
# 0.51 fF each in the slow RVT library of the platform.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 $outputs

# BRIDGE
# The command and response of the APB bridge are held across a four-phase
# thn_sync handshake, which holds only if they settle within two periods of
# the receiving clock. Every path from a register of one clock to a register
# of the other is therefore bounded to one receiving period without clock
# latency, and is not checked for hold. These are the command and request
# into the core, the response and acknowledge into the APB half and, in
# thn_top, the core reset into the APB half's synchronizer. The clocks are
# not grouped as asynchronous, because OpenSTA then leaves these paths
# unconstrained.
#
# A path from a port of one clock to the other is a reset level taken in by
# a synchronizer, and is not timed.
if {[llength $clocks] == 2} {
  set core_group [get_clocks -quiet {core_clk core_io}]
  set apb_group [get_clocks -quiet {apb_clk apb_io}]
  set core_period [get_property [get_clocks core_clk] period]
  set apb_period [get_property [get_clocks apb_clk] period]
  set_max_delay $core_period -ignore_clock_latency -from $apb_group -to $core_group
  set_max_delay $apb_period -ignore_clock_latency -from $core_group -to $apb_group
  set_false_path -hold -from $apb_group -to $core_group
  set_false_path -hold -from $core_group -to $apb_group
  set_false_path -from $apb_inputs -to $core_group
  set_false_path -from $core_inputs -to $apb_group
}
