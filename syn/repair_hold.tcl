# ============================================================================
# repair_hold.tcl : hold repair limits before CTS and global routing
# ============================================================================

# ---- buffer limit ----
# The resizer stops the hold repair once its buffers reach a share of the
# instance count (20% by default, at least 100). A unit that is mostly a
# register pipeline needs two to three buffers on each direct register to
# register path to reach the hold margin at the fast corner, so the repair of
# oc_alu_ctrl stopped at that limit with every endpoint above zero but below
# the margin. The limit is raised to OC_HOLD_BUFFER_PERCENT.
#
# An input that a registered unit passes straight to an output needs about
# 50 ps of buffers at the fast corner, four or five of them, and oc_alu_ctrl
# passes the lane results to the write-back unit in this way. Its repair
# stopped at the resizer's highest limit (as many buffers as instances)
# with 1,485 buffers at -33.7 ps. A repair that stops at the limit is
# therefore started again, up to OC_HOLD_REPAIR_PASSES passes, and each pass
# may insert as many buffers as the unit then has instances.
if {[llength [info commands oc_flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper oc_flow_repair_timing_helper

  proc repair_timing_helper {args} {
    for {set pass 1} {1} {incr pass} {
      set failed [catch {
        oc_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(OC_HOLD_BUFFER_PERCENT)
      } message]
      if {!$failed} {
        return
      }
      if {$pass >= $::env(OC_HOLD_REPAIR_PASSES) || ![string match *RSZ-0060* $message]} {
        error $message
      }
      puts "Hold repair pass $pass stopped at the buffer limit, starting pass [expr {$pass + 1}]"
    }
  }
}
