# ============================================================================
# repair_hold.tcl : hold repair limits before CTS and global routing
# ============================================================================

# ---- buffer limit ----
# The resizer stops the hold repair once its buffers reach a share of the
# instance count (20% by default, at least 100). A unit that is mostly a
# register pipeline needs two to three buffers on each direct register to
# register path to reach the hold margin at the fast corner, so the repair of
# oc_alu_ctrl stopped at that limit with every endpoint above zero but below
# the margin. An input that a registered unit passes straight to an output
# needs about 50 ps of buffers at that corner, four or five of them, so the
# repair of oc_alu_ctrl, whose lane results pass through it to the
# write-back unit, stopped again at a limit of 100% with 1,485 buffers and
# -33.7 ps. The limit is raised to OC_HOLD_BUFFER_PERCENT.
if {[llength [info commands oc_flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper oc_flow_repair_timing_helper

  proc repair_timing_helper {args} {
    oc_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(OC_HOLD_BUFFER_PERCENT)
  }
}
