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
set out_delay_min 0

set data_inputs [all_inputs -no_clocks]

# ---- neighbouring unit clock ----
# An input is driven by a flop of the neighbouring unit on the same clock
# tree, so it cannot change before that tree's insertion delay. The minimum
# input delay is taken against a virtual clock whose source latency is the
# smallest insertion delay measured at the fast corner, rounded down. The
# latency is set with -source because the flow drops a virtual clock latency
# set without it. The maximum input delay stays against the ideal clock, so
# the setup budgets are unchanged.
set insertion_delay 60

create_clock -name clk_neighbour -period $clk_period
set_clock_latency -source $insertion_delay [get_clocks clk_neighbour]

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk_neighbour -add_delay $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ---- exceptions ----
# The block reset asserts asynchronously and is released through the reset
# synchronizer inside oc_sm, so the raw port has no cycle relation to clk.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "oc_sm"} {
  set_false_path -from [get_ports rst_n]
}
