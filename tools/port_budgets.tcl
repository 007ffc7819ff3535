# Times at the ports of the agent's units, for syn/port_budgets.py. Reads the
# agent assembled from its units as each is synthesized alone, and the
# arrival_max and required_max properties of pins and ports are the router's
# own, which OpenROAD does not have. Buffers the nets of high
# fan-out as the layout would, and writes one line for every port bit of every
# unit: the top-level net it joins, the latest arrival and earliest required
# time with the agent's own port budgets, and the same with those budgets at
# zero, which leaves the logic alone. Inputs come from the environment:
# BUDGET_LEFS, BUDGET_LIBS, BUDGET_NETLIST, BUDGET_SDC, and the folder BUDGET_OUT for
# ports.tsv, top_cells.tsv and top_ports.tsv.

foreach lef $::env(BUDGET_LEFS) {
  read_lef $lef
}
foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design tst_l2c -hier
read_sdc $::env(BUDGET_SDC)

# The units and the top-level nets between them, before repair adds buffers
set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
  }
}
set connections {}
foreach unit $units {
  foreach pin [get_pins [get_full_name $unit]/*] {
    set net [get_nets -quiet -of_objects $pin]
    set net_name none
    set ports {}
    if {$net ne ""} {
      set net_name [get_full_name $net]
      foreach port [get_ports -quiet -of_objects $net] {
        lappend ports [get_full_name $port]
      }
    }
    if {$ports eq ""} {
      set ports none
    }
    dict set connections [get_full_name $pin] [list [get_property $pin direction] $net_name [join $ports ,]]
  }
}

# The cells of the top itself: the reset synchronizer, ties, and inverters and
# buffers that synthesis put on wires between units
set top_cells {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical] || [string first / [get_full_name $cell]] >= 0} {
    continue
  }
  set inputs {}
  set outputs {}
  foreach pin [get_pins -of_objects $cell] {
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    if {[get_property $pin direction] eq "output"} {
      lappend outputs [get_full_name $net]
    } elseif {![get_property $pin is_register_clock]} {
      lappend inputs [get_full_name $net]
    }
  }
  lappend top_cells [list [get_full_name $cell] [get_property $cell ref_name] [join $inputs ,] [join $outputs ,]]
}

set port_nets {}
foreach port [get_ports *] {
  set net [get_nets -quiet -of_objects $port]
  dict set port_nets [get_full_name $port] [list [get_property $port direction] \
    [expr {$net eq "" ? "none" : [get_full_name $net]}]]
}

# Synthesis leaves nets of thousands of loads to the layout's repair, and
# timed as they stand they would take tens of nanoseconds. The buffering here
# is an estimate only, and wires are left out.
initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
set_max_fanout 20 [current_design]
set_max_transition 200 [current_design]
repair_design

# The reset synchronizer's budget is fixed by the SDC, not shared
set_false_path -from [get_cells u_sync_reset*]

proc time_of {value} {
  if {$value eq "" || [string match "*INF*" $value]} {
    return none
  }
  return [format %.1f $value]
}

# A port's times are those of the cells on its net: the latest arrival at a
# driver and the earliest required time at a load. A module's port has none
# of its own, and where no cell beyond it reads the net, none at all.
proc latest {pins property} {
  set times {}
  foreach pin $pins {
    set value [get_property $pin $property]
    if {$value ne "" && ![string match "*INF*" $value]} {
      lappend times $value
    }
  }
  return $times
}

proc sample {units} {
  set times {}
  foreach unit $units {
    foreach pin [get_pins [get_full_name $unit]/*] {
      set arrivals {}
      set requireds {}
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne "" && ![catch {sta::net_driver_pins $net} drivers] && ![catch {sta::net_load_pins $net} loads]} {
        set arrivals [latest $drivers arrival_max]
        set requireds [latest $loads required_max]
      } else {
        # A net that repair split at the top: the module port's own times
        set arrivals [latest [list $pin] arrival_max]
        set requireds [latest [list $pin] required_max]
      }
      set arrival [expr {$arrivals eq "" ? "none" : [format %.1f [tcl::mathfunc::max {*}$arrivals]]}]
      set required [expr {$requireds eq "" ? "none" : [format %.1f [tcl::mathfunc::min {*}$requireds]]}]
      dict set times [get_full_name $pin] [list $arrival $required]
    }
  }
  return $times
}

# The assembled agent's own timing before any wire, for the log
report_worst_slack -max -digits 1
report_checks -path_delay max -digits 1

set with_ports [sample $units]
set port_times {}
dict for {name wiring} $port_nets {
  set port [get_ports $name]
  lappend port_times [list $name {*}$wiring [time_of [get_property $port arrival_max]] \
    [time_of [get_property $port required_max]]]
}

# The same with the agent's port budgets at zero
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_ports 0 $data_inputs
set_output_delay -clock clk_ports 0 [all_outputs]
set logic_only [sample $units]

set out [open [file join $::env(BUDGET_OUT) ports.tsv] w]
puts $out "pin\tdirection\tnet\tports\tarrival\trequired\tlogic_arrival\tlogic_required"
dict for {name wiring} $connections {
  puts $out [join [list $name {*}$wiring {*}[dict get $with_ports $name] {*}[dict get $logic_only $name]] "\t"]
}
close $out

set out [open [file join $::env(BUDGET_OUT) top_cells.tsv] w]
puts $out "cell\tref\tinputs\toutputs"
foreach cell $top_cells {
  puts $out [join $cell "\t"]
}
close $out

set out [open [file join $::env(BUDGET_OUT) top_ports.tsv] w]
puts $out "port\tdirection\tnet\tarrival\trequired"
foreach port $port_times {
  puts $out [join $port "\t"]
}
close $out
