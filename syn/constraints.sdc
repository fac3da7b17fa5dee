# Grevillea-SLC timing constraints

set clk_name clk
set clk_port_name i_clk
set clk_period 1739
set clk_uncertainty 50

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty $clk_uncertainty [get_clocks $clk_name]

# Split the ports
# Ports that reach a pin of the block (PHY, AXI4-Stream, APB, tick, interrupt, reset) keep the
# block budget. Every other port of a unit faces a neighbouring unit.
set non_clock_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]
set block_port_pattern {.*(phy_|apb_|_t(valid|ready|data|keep|last|user)|tick|irq|rst_n).*}
set block_inputs [get_ports -quiet -regexp $block_port_pattern -filter "direction == input"]
set block_inputs [delete_from_list $block_inputs [get_ports $clk_port_name]]
set block_outputs [get_ports -quiet -regexp $block_port_pattern -filter "direction == output"]
set unit_inputs [delete_from_list $non_clock_inputs $block_inputs]
set unit_outputs [delete_from_list [all_outputs] $block_outputs]

# Reference every port budget to the clock at a flop
# After clock tree synthesis a neighbouring unit launches and captures with the same insertion
# delay as this one, so the port times follow the clock at one of this design's flops.
set reference_cell [lindex [get_cells -hierarchical -filter "ref_name =~ DFF*"] 0]
set reference_pin [get_pins -of_objects $reference_cell -filter "direction == input && name == CLK"]

# Budget the block pins, in picoseconds against the clock edge
set_input_delay -max 500 -clock $clk_name -reference_pin $reference_pin $block_inputs
set_input_delay -min 50 -clock $clk_name -reference_pin $reference_pin $block_inputs
set_output_delay -max 500 -clock $clk_name -reference_pin $reference_pin $block_outputs
set_output_delay -min 50 -clock $clk_name -reference_pin $reference_pin $block_outputs

# Budget the ports between units
# By default a unit may spend 35% of the cycle from its flops to an output and 60% from an input
# to its flops, so a path that leaves one unit and enters the next fits one cycle with 5% left
# for the wire between them. An input is assumed to change no earlier than 20 ps after the edge,
# the fast corner clock-to-output time of a flop, and every output is held at least that long.
set unit_output_share 0.35
set unit_input_share 0.60
set unit_hold_time 20
set unit_input_delay [expr {round($clk_period * (1.0 - $unit_input_share))}]
set unit_output_delay [expr {round($clk_period * (1.0 - $unit_output_share))}]

# Take the maximum delays of a unit from the synthesized block
# The default split cannot hold a path that passes through a unit without a flop, so a unit laid
# out alone gets each port's time from the block's own timing (make synth writes them). An
# output's budget gives back the clock uncertainty, which the capturing unit already charges.
array unset port_budget
if {[current_design] ne "gsl_top"} {
  set budget_file $::env(GSL_PORT_BUDGETS)/[current_design].sdc
  if {![file exists $budget_file]} {
    error "no port budgets for [current_design], run make synth first"
  }
  source $budget_file
}
foreach port $unit_inputs {
  set name [get_full_name $port]
  set delay $unit_input_delay
  if {[info exists port_budget($name)]} {
    set delay $port_budget($name)
  }
  set_input_delay -max $delay -clock $clk_name -reference_pin $reference_pin $port
  set_input_delay -min $unit_hold_time -clock $clk_name -reference_pin $reference_pin $port
}
foreach port $unit_outputs {
  set name [get_full_name $port]
  set delay $unit_output_delay
  if {[info exists port_budget($name)]} {
    set delay [expr {$clk_period - $port_budget($name) - $clk_uncertainty}]
  }
  set_output_delay -max $delay -clock $clk_name -reference_pin $reference_pin $port
  set_output_delay -min [expr {-$unit_hold_time}] -clock $clk_name -reference_pin $reference_pin $port
}
