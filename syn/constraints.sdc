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
# An input may change 50 ps after the edge at the earliest. An output must hold its value for
# 20 ps after the edge, so its minimum output delay is negative. A block input is driven by a
# two-strength buffer and a block output drives 4 fF, about the load the flow assumes for a net.
set block_input_hold 50
set block_output_hold 20
set block_output_load 4
set block_input_cell BUFx2_ASAP7_75t_R
set_input_delay -max 500 -clock $clk_name -reference_pin $reference_pin $block_inputs
set_input_delay -min $block_input_hold -clock $clk_name -reference_pin $reference_pin $block_inputs
set_output_delay -max 500 -clock $clk_name -reference_pin $reference_pin $block_outputs
set_output_delay -min [expr {-$block_output_hold}] -clock $clk_name -reference_pin $reference_pin \
  $block_outputs
if {[llength $block_inputs] > 0} {
  set_driving_cell -lib_cell $block_input_cell -pin Y $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_load $block_output_load $block_outputs
}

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

# Paths through a unit
# These ports are joined inside their unit without a flop, so one path runs from the unit that
# drives the input to the units that load the output. The times (ps, input arrival and output
# time) are those make synth derived for the port budgets and move with the RTL. The unit keeps
# their difference for its own logic. A path from one unit through a second to a third needs a
# flop in the RTL, and those are named below.
#
# gsl_framer chooses the word for the pull of the multi-lane transmitter and answers the chosen
# source in the same cycle, so every source can offer its next word at once.
#   inputs: i_link_up 406, i_init_req 433, i_ack_req 434, i_pull 487, i_nack_req 491,
#   i_fct_req 495, i_retry_req 502, i_frame_valid 524
#   outputs: o_busy 760, o_retry_sent 853, o_frame_ready 893, o_ack_sent 936, o_init_sent 939,
#   o_nack_sent 977, o_fct_sent 997
#   Nearly every input reaches every output. A pair needs a flop unless its output goes back
#   to the unit that drives its input, as a request does to its own o_*_sent and i_pull does
#   to o_busy.
#
# gsl_mac withdraws a grant that meets a tick at the port and reports the credit without it, so
# no grant ever meets a tick. The tick comes from a pin of the block.
#   i_tick 500 to o_grant_valid 691 and to o_tx_credit 1006
#
# gsl_retry_rx accepts a frame in the cycle its end word arrives, so the receive buffer commits
# or rewinds and the broadcast unit takes the frame at once. This path needs a flop.
#   i_link_up 242, i_frame_end 264, i_frame_ok 264, i_frame_seq 294, i_frame_violation 383 to
#   o_frame_accept 777
#
# gsl_retry_tx takes a NACK from a lane or from the deframer in the cycle it arrives, so the
# framer aborts its frame at once and the response stays within 24 cycles. It opens the grant
# window only while the link is up. Both paths need a flop.
#   i_link_up 401, i_nack_valid 452, i_fast_nack_valid 463, i_fast_nack_field 481,
#   i_nack_field 499, i_restart 579, i_resume_valid 579 to o_nack_taken 946
#   i_link_up 401 to o_grant_open 776
#
# gsl_vc_rx_bank flags a credit violation from the start word of the frame and asks for an FCT
# only while the link is up. Both paths need a flop.
#   i_frame_vc 197, i_frame_bcast 217, i_frame_start 224 to o_frame_violation 383
#   i_link_up 413 to o_fct_req 495
#
# gsl_vc_rx, gsl_vc_tx and their banks count a packet for the statistics in the cycle its last
# word crosses the AXI4-Stream port.
#   gsl_vc_rx i_tready 500 to o_packet 778
#   gsl_vc_tx i_tvalid 500 and i_tlast 500 to o_packet 795
#
# gsl_stats decodes the APB address into its read data, which gsl_regs registers.
#   i_addr 500 to o_hit 1277 and o_read_data 1209
