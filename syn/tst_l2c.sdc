# Timing constraints of tst_l2c: one 333 MHz clock. ASAP7 libraries count in picoseconds.

set clock_period 3000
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
set_clock_uncertainty 60 [all_clocks]

# Inputs arrive after a third of the cycle at the latest and right after the
# edge at the earliest. rst_ni gets the delays of a data pin, because its
# fan-out is only buffered during placement and we do not time it as a reset
# before then.
set data_inputs [delete_from_list [all_inputs] $clock_port]
set_input_delay -clock clk_ports -max [expr {0.33 * $clock_period}] $data_inputs
set_input_delay -clock clk_ports -min 30 $data_inputs

# stop_id_i is a strap, tied at integration and never changed while the clock
# runs, so no path from it is timed. The ring inputs still carry the stop's
# take and removal decisions, and those are timed in full.
set_false_path -from [get_ports stop_id_i*]

# Receivers capture in flops and need the last third of the cycle; the
# negative minimum is their hold time
set_output_delay -clock clk_ports -max [expr {0.33 * $clock_period}] [all_outputs]
set_output_delay -clock clk_ports -min -20 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
