# Timing constraints of tst_l2c: one 333 MHz clock. ASAP7 libraries count in picoseconds.

set clock_period 3000
set clock_uncertainty 60
set clock_port [get_ports clk_i]
create_clock -name clk -period $clock_period $clock_port
set_clock_transition 20 [get_clocks clk]

# Port clock
# The neighbouring stops and the L1 launch from and capture in flops on a
# clock tree like ours, and we assume it has the insertion delay of ours.
# Their edge is the virtual clock clk_ports, to which the layout gives that
# delay as source latency at every step, so both sides of a port see the
# same tree. Counted from the ideal edge instead, the inputs would lose the
# depth of the tree in hold and the outputs in setup.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty $clock_uncertainty [all_clocks]

# Port budgets
# Each side of a link gets its own share of one cycle less the uncertainty.
# Over one link the sender's launch share, the wire and the receiver's
# capture share add up to the cycle less the uncertainty. An input's maximum
# delay is the neighbour's launch share plus the wire, and an output's is the
# wire plus the neighbour's capture share. The ring's neighbour is another agent:
# our outputs must leave within 840 ps and our take decisions need the
# remaining 1950 ps. The L1, the APB bridge and the interrupt controller
# drive from flops within 500 ps and capture with up to 1240 ps of logic.
set usable [expr {$clock_period - $clock_uncertainty}]
set ring_launch 840
set ring_wire 150
set ring_capture [expr {$usable - $ring_launch - $ring_wire}]
set local_launch 500
set local_capture 1240
set l1_wire 100
set bridge_wire 300

# Ports with no budget below keep a third of the cycle each way. Of the
# agent's own ports that is rst_ni, which reaches only the two flops of the
# reset synchronizer, so that their recovery and removal checks stay timed.
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -clock clk_ports -max [expr {0.33 * $clock_period}] $data_inputs
set_output_delay -clock clk_ports -max [expr {0.33 * $clock_period}] [all_outputs]

set ring_inputs [get_ports -quiet {ring_req_i* ring_tok_i* ring_data_i*}]
set ring_outputs [get_ports -quiet {ring_req_o* ring_tok_o* ring_data_o*}]
set l1_inputs [get_ports -quiet {core_req_valid_i core_req_i* core_wb_valid_i core_wb_i* core_rsp_ready_i \
  probe_ready_i probe_rsp_valid_i probe_rsp_i*}]
set l1_outputs [get_ports -quiet {core_req_ready_o core_wb_ready_o core_rsp_valid_o core_rsp_o* probe_valid_o \
  probe_o* probe_rsp_ready_o}]
set bridge_inputs [get_ports -quiet {apb_psel_i apb_penable_i apb_pwrite_i apb_paddr_i* apb_pwdata_i*}]
set bridge_outputs [get_ports -quiet {apb_prdata_o* apb_pready_o apb_pslverr_o irq_o}]

if {[llength $ring_inputs] > 0} {
  set_input_delay -clock clk_ports -max [expr {$ring_launch + $ring_wire}] $ring_inputs
  set_output_delay -clock clk_ports -max [expr {$ring_wire + $ring_capture}] $ring_outputs
}
if {[llength $l1_inputs] > 0} {
  set_input_delay -clock clk_ports -max [expr {$local_launch + $l1_wire}] $l1_inputs
  set_output_delay -clock clk_ports -max [expr {$l1_wire + $local_capture}] $l1_outputs
}
if {[llength $bridge_inputs] > 0} {
  set_input_delay -clock clk_ports -max [expr {$local_launch + $bridge_wire}] $bridge_inputs
  set_output_delay -clock clk_ports -max [expr {$bridge_wire + $local_capture}] $bridge_outputs
}

# Ports between units
# A unit laid out alone takes the budgets of its place in the agent from the
# file that UNIT_BUDGETS names, which make budgets writes. Over every link
# between two units the sender's output delay and the receiver's input delay
# add up to the cycle less the uncertainty and 100 ps of wire, so no path
# across units gets more than one cycle. A unit's rst_ni comes from a flop
# of the reset synchronizer and gets its clock-to-output and the wire across
# the die.
if {[info exists ::env(UNIT_BUDGETS)] && $::env(UNIT_BUDGETS) ne ""} {
  set_input_delay -clock clk_ports -max 400 [get_ports rst_ni]
  source $::env(UNIT_BUDGETS)
}

# Every input arrives no sooner than 30 ps after the edge, and every receiver
# holds its input for 20 ps
set_input_delay -clock clk_ports -min 30 $data_inputs
set_output_delay -clock clk_ports -min -20 [all_outputs]

# stop_id_i is a strap, tied at integration and never changed while the clock
# runs, so no path from it is timed. The ring inputs still carry the stop's
# take and removal decisions, and those are timed in full.
set_false_path -from [get_ports stop_id_i*]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
