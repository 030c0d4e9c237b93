# Palmira-FEC unit constraints

# Define the core clock, 450 MHz in picoseconds
set clk_period 2220
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# Time the ports against the clock of a neighbouring flop
# On the block's balanced clock tree the flops of a neighbouring unit see the same insertion
# delay as those of this unit, in each corner, so every port delay counts from the clock
# arrival at one flop of the unit. Before the clock tree that arrival is the ideal edge. A fixed
# latency cannot follow both corners, so it padded the outputs of units with a shallow tree
# with hold buffers at BC and failed the flop outputs of deep ones at WC. The flop is the first
# by name, so that every stage picks the same one.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match "fake*" [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  if {$reference_pin eq "" ||
      [string compare [get_full_name $pin] [get_full_name $reference_pin]] < 0} {
    set reference_pin $pin
  }
}
if {$reference_pin eq ""} {
  error "no flop clock pin to time the ports against"
}
set port_clock [list -clock clk_i -reference_pin $reference_pin]

# Reserve margin for clock jitter
set_clock_uncertainty -setup 40 [all_clocks]

# Budget the unit boundary
# The two shares of a path between units add up to one cycle. A unit may use 30 % of the cycle
# from a flop to an output, and the neighbour 70 % from its input to a flop. A path straight
# from an input to an output has no share left.
set input_max_delay [expr {0.3 * $clk_period}]
set output_max_delay [expr {0.7 * $clk_period}]

# Use the fastest clock-to-output of a neighbouring flop at the fast corner as the earliest
# input change
set input_min_delay 30

# Keep outputs stable for 10 ps after the edge to cover the hold time of the receiving flop.
# The negative value asks for that much delay on the path to the port.
set output_min_delay -10

# Apply the port delays
set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max $input_max_delay {*}$port_clock $data_inputs
set_input_delay -min $input_min_delay {*}$port_clock $data_inputs
set_output_delay -max $output_max_delay {*}$port_clock [all_outputs]
set_output_delay -min $output_min_delay {*}$port_clock [all_outputs]

# Give the APB ports the block budget
# The APB ports of the register file are ports of the block, faced by the SoC's APB master and
# not by a unit. The inputs keep 30 % of the cycle. Read data, ready and error are driven in the
# access cycle from those inputs and from the status inputs, so the register file takes the next
# 30 % and leaves the master 40 % to capture them. The top level has the same ports.
set unit $::env(DESIGN_NAME)
set apb_output_max_delay [expr {0.4 * $clk_period}]

if {$unit in {plm_regfile plm_fec_top}} {
  set apb_outputs [get_ports {apb_pready_o apb_prdata_o[*] apb_pslverr_o}]
  set_output_delay -max $apb_output_max_delay {*}$port_clock $apb_outputs
}

# Split the transmit request round trip along its chain
# A TX_SWITCH_AT or TX_INJECT write is decoded from the APB inputs into tx_req_o, the
# framer compares it in the same cycle, and its refusal (stat_o.refused) returns to flops of
# the register file before the next edge. The shares of the chain add up to one cycle: the
# APB inputs 30 %, the decode 15 %, the framer compare 35 % and the capture in the register
# file 20 %. Each share covers the path measured after synthesis with margin. The other
# status bits leave framer flops and keep the unit budget. refused is the last field of
# plm_tx_stat_t, so it is bit 0.
set request_arrival [expr {0.45 * $clk_period}]
set refusal_arrival [expr {0.8 * $clk_period}]

if {$unit eq "plm_regfile"} {
  set_output_delay -max [expr {$clk_period - $request_arrival}] {*}$port_clock \
    [get_ports {tx_req_o[*]}]
  set_input_delay -max $refusal_arrival {*}$port_clock [get_ports {tx_stat_i[0]}]
} elseif {$unit eq "plm_tx_framer"} {
  set_input_delay -max $request_arrival {*}$port_clock [get_ports {req_i[*]}]
  set_output_delay -max [expr {$clk_period - $refusal_arrival}] {*}$port_clock \
    [get_ports {stat_o[0]}]
}

# Split the credit return of the decode loop along its chain
# A group leaves the decoders from a flop, and in the same cycle the router turns its arrival,
# a pop or a cut into credit_return_o, which the scheduler adds into its credit count. The
# shares add up to one cycle: the decoder output 10 %, the router 40 % and the scheduler 50 %.
# The router's longest part starts at its own scatter step count, not at the decoder valid.
set credit_valid_arrival [expr {0.1 * $clk_period}]
set credit_return_arrival [expr {0.5 * $clk_period}]

if {$unit eq "plm_bch_dec"} {
  set_output_delay -max [expr {$clk_period - $credit_valid_arrival}] {*}$port_clock \
    [get_ports valid_o]
} elseif {$unit eq "plm_corr_router"} {
  set_input_delay -max $credit_valid_arrival {*}$port_clock [get_ports dec_valid_i]
  set_output_delay -max [expr {$clk_period - $credit_return_arrival}] {*}$port_clock \
    [get_ports {credit_return_o[*]}]
} elseif {$unit eq "plm_sched"} {
  set_input_delay -max $credit_return_arrival {*}$port_clock [get_ports {credit_return_i[*]}]
}

# Take the bank fill levels straight from flops
# Every store and window bank reports its fill levels from a register, and the router feeds
# them through its admission bound into registers in the same cycle. The levels leave their
# flops within 10 % of the cycle, so the router keeps the other 90 %.
set level_arrival [expr {0.1 * $clk_period}]
set level_output_delay [expr {$clk_period - $level_arrival}]

if {$unit in {plm_syn_bank plm_syn_store}} {
  set_output_delay -max $level_output_delay {*}$port_clock [get_ports {upd_level_o[*]}]
} elseif {$unit eq "plm_wm_bank"} {
  set_output_delay -max $level_output_delay {*}$port_clock [get_ports {level_o[*]}]
} elseif {$unit eq "plm_window_mem"} {
  set_output_delay -max $level_output_delay {*}$port_clock [get_ports {flip_level_o[*]}]
} elseif {$unit eq "plm_corr_router"} {
  set_input_delay -max $level_arrival {*}$port_clock [get_ports {upd_level_i[*] flip_level_i[*]}]
}

# Split the store's issue read between a bank and the store
# A bank returns an issued entry from its macro with the bypass and the updates taken in, and
# the store selects the bank of each decoder lane into a register in the same cycle. The bank
# takes half of the cycle and the store's selection the other half.
set issue_arrival [expr {0.5 * $clk_period}]

if {$unit eq "plm_syn_bank"} {
  set_output_delay -max [expr {$clk_period - $issue_arrival}] {*}$port_clock \
    [get_ports {issue_data_o[*]}]
}

# Drive and load the ports like a neighbouring unit
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Exclude the paths through the clear pins
# The chip reset falls at any time relative to clk_i and stays low for several cycles, so no
# edge captures a path that starts at its fall. A soft reset is asserted by a CTRL write at an
# edge c and held for at least two edges, because the write that releases it is a second APB
# access. The register file masks the inputs of that direction and the top level gates its
# three port enables from the CTRL flop, so no flop outside the direction samples the clear at
# c + 1. Flops of the direction with a clear stay held, and those without one hold data that is
# written again before it is used. The release of either reset is covered by the recovery and
# removal checks, and its fall runs through the same buffer tree. The set pin's rising arc to
# QN leaves a flop with a tied clear unchanged. The rule is written by pin, not by port, so
# it also covers a soft reset tree that starts at a CTRL flop inside an assembled unit.
set_false_path -through [all_registers -async_pins] -through [all_registers -output_pins]
