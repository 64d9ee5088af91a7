# ============================================================================
# report_pnr.tcl : routed timing per corner and unrouted nets
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/pnr_timing.rpt w]

# ---- worst slack per corner ----
foreach scene {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1]
    set worst ""
    foreach path $paths {
      set value [sta::time_sta_ui [$path slack]]
      if {$worst eq "" || $value < $worst} {
        set worst $value
      }
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $report [format "slack %-5s %-2s %s" $check $scene $worst]
  }
}

# ---- unrouted nets ----
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report

# ---- clock insertion delay ----
foreach scene {WC BC} {
  report_clock_latency -clocks clk -scenes $scene -digits 1 >> $::env(REPORTS_DIR)/pnr_timing.rpt
}
