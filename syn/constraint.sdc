# ============================================================================
# constraint.sdc : one 400 MHz clock and port budgets
# ============================================================================

# ---- clock ----
set clk_period 2500
set clk_port   [get_ports clk]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# ---- port budgets ----
# Units are picoseconds. A unit boundary gets a fifth of the cycle on each
# side, which leaves the sending and receiving unit a registered handoff.
set in_delay_max  500
set in_delay_min  50
set out_delay_max 500

set data_inputs [all_inputs -no_clocks]

# ---- neighbouring unit clock ----
# An input is driven by a flop of the neighbouring unit on the same clock
# tree, so it cannot change before that tree's insertion delay. The input
# delays are taken from the clock pin of one register of this unit, which
# stands for the neighbour's flop, so after clock-tree synthesis they follow
# the propagated insertion delay of each corner. The flow drops the latency
# of a virtual clock unless it is set with -source, and one source latency
# cannot match both corners. The maximum input delay moves by the same
# latency, which tightens setup and keeps the budget of a fifth of a cycle
# after the neighbour's clock edge. A unit without registers keeps the ideal
# clock.
set reference_pin [lindex [all_registers -clock_pins] 0]
set reference     [expr {$reference_pin eq "" ? {} : [list -reference_pin $reference_pin]}]

set_input_delay  -max $in_delay_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $in_delay_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]

# ---- output hold ----
# The receiving unit repairs its hold paths against an input that changes
# no earlier than in_delay_min after its reference register is clocked. An
# output must therefore change no earlier than that, against the same
# reference, so the minimum output delay is its negative.
set_output_delay -min [expr {-$in_delay_min}] -clock clk {*}$reference [all_outputs]

# ---- hold through a unit without registers ----
# Every path of a unit without registers runs from an input to an output,
# between flops of the neighbouring units. The sending unit's output check
# already keeps its outputs from changing until the clock uncertainty after
# the time that the receiving unit assumes, so the uncertainty is not
# counted again on the way through, where it would ask each feed-through
# for 50 ps of delay of its own. Setup keeps it, and a unit with registers
# keeps it on every path.
if {$reference eq ""} {
  set_clock_uncertainty -hold 0 [get_clocks clk]
}

# ---- late load-store response ready ----
# The load-store unit decides lsu_l1_rsp_ready_m4 late in the cycle (about
# 1,200 ps after the edge), so the cycle is split at 1,300 ps instead of
# giving each side four fifths. Both sides are tighter than the default.
set rsp_ready_in_max  1300
set rsp_ready_out_max 1150

set rsp_ready_in  [get_ports -quiet lsu_l1_rsp_ready_m4 -filter "direction == input"]
set rsp_ready_out [get_ports -quiet lsu_l1_rsp_ready_m4 -filter "direction == output"]
if {[llength $rsp_ready_in]} {
  set_input_delay -max $rsp_ready_in_max -clock clk {*}$reference $rsp_ready_in
}
if {[llength $rsp_ready_out]} {
  set_output_delay -max $rsp_ready_out_max -clock clk $rsp_ready_out
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ---- exceptions ----
# The block reset asserts asynchronously and is released through the reset
# synchronizer inside oc_sm, so the raw port has no cycle relation to clk.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "oc_sm"} {
  set_false_path -from [get_ports rst_n]
}
