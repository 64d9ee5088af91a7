# ============================================================================
# report_synth.tcl : slow-corner timing of a synthesized netlist
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_raw      $::env(REPORTS_DIR)/synth_timing_wc.rpt
set report_buffered $::env(REPORTS_DIR)/synth_timing_wc_buffered.rpt
set paths           $::env(SYN_REPORT_PATHS)

# Before placement the reset nets are unbuffered, so only data pins are timed
sta::set_recovery_removal_checks_enabled 0

proc report_timing_to { report paths } {
  report_checks -path_delay max -scenes WC -group_path_count $paths -endpoint_path_count 1 \
    -format end > $report
  report_checks -path_delay max -scenes WC -fields {input fanout} -digits 1 >> $report
  report_checks -path_delay min -scenes BC -format end >> $report
}

# ---- netlist as synthesized ----
puts "design $::env(DESIGN_NAME)"
puts "cells  [llength [get_cells -hierarchical *]]"
report_worst_slack -max
report_tns -max
report_worst_slack -min
report_timing_to $report_raw $paths

# ---- after buffering ----
# Hierarchical synthesis leaves nets that fan out across module boundaries
# unbuffered. The layout flow buffers them after placement; buffering them
# here first gives the figure that placement starts from.
repair_design -pre_placement
puts "buffered"
report_worst_slack -max
report_tns -max
report_timing_to $report_buffered $paths
puts "report $report_raw"
puts "report $report_buffered"
