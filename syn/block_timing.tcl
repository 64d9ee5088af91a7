# ============================================================================
# block_timing.tcl : slow-corner timing of one block over its child models
# ============================================================================

set block  $::env(STA_BLOCK)
set top    $::env(DESIGN_NAME)
set paths  $::env(STA_PATHS)
set models [expr {[info exists ::env(STA_MODELS)] ? $::env(STA_MODELS) : ""}]

# ---- child masters ----
# The database needs a master for every instance, so each child model gets
# an empty block master with the pins of its Liberty cell.
proc model_master {library model} {
  set handle [open $model]
  set text [read $handle]
  close $handle
  regexp {cell \("([^"]+)"\)} $text -> name
  set master [odb::dbMaster_create $library $name]
  $master setType BLOCK
  $master setWidth 1000
  $master setHeight 1000
  foreach {-> pin direction} [regexp -all -inline {pin\("([^"]+)"\) \{\s*direction : (\w+);} $text] {
    odb::dbMTerm_create $master $pin [string toupper $direction] SIGNAL
  }
  $master setFrozen
}

# A child without a netlist gets a master with the ports that the block's
# checkpoint gives its black box, and no timing, so no path through it is
# timed.
proc box_master {library name text} {
  set master [odb::dbMaster_create $library $name]
  $master setType BLOCK
  $master setWidth 1000
  $master setHeight 1000
  set start [string first "\nmodule \\$name\n" $text]
  set body  [string range $text $start [string first "\nend\n" $text $start]]
  foreach {-> width offset direction pin} [regexp -all -inline \
      {wire (?:width (\d+) )?(?:offset (\d+) )?(?:upto )?(input|output|inout) \d+ \\(\S+)} $body] {
    set width  [expr {$width eq "" ? 1 : $width}]
    set offset [expr {$offset eq "" ? 0 : $offset}]
    set type   [string toupper $direction]
    if {$width == 1 && $offset == 0} {
      odb::dbMTerm_create $master $pin $type SIGNAL
      continue
    }
    for {set bit $offset} {$bit < $offset + $width} {incr bit} {
      odb::dbMTerm_create $master "$pin\[$bit\]" $type SIGNAL
    }
  }
  $master setFrozen
}

# ---- link ----
foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
set database [ord::get_db]
set library  [odb::dbLib_create $database models [$database getTech]]
foreach model $models {
  read_liberty $model
  model_master $library $model
}
set boxes [expr {[info exists ::env(STA_BOXES)] ? $::env(STA_BOXES) : ""}]
if {[llength $boxes]} {
  set handle [open $::env(STA_CHECKPOINT)]
  set checkpoint [read $handle]
  close $handle
  foreach name $boxes {
    box_master $library $name $checkpoint
    puts "black box $name"
  }
}
read_verilog $::env(STA_NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)

# Before placement the reset nets are unbuffered, so only data pins are timed
sta::set_recovery_removal_checks_enabled 0

puts "block $block"
puts "cells [sta::network_leaf_instance_count]"

# ---- buffering ----
# Synthesis leaves the ports and the nets between kept modules and child
# blocks unbuffered, so they are buffered as the layout flow would, and the
# model for the parent is written from the buffered netlist. Without the
# port buffers a port that fans out inside the block shows its whole load
# to the parent's driver.
buffer_ports -inputs -outputs
repair_design -pre_placement
puts "buffered cells [sta::network_leaf_instance_count]"

# ---- model for the parent ----
# The port budgets stand in for the neighbours only until the parent is
# timed, so below the top they are dropped once the model is written and
# only paths that start and end inside the block are reported. The model
# takes longer the more input bits the block has, so it is written only
# when the parent has a netlist.
if {$top ne "oc_sm"} {
  if {$::env(STA_MODEL)} {
    write_timing_model -library_name $block -cell_name $top $block.lib
  }
  set_false_path -from [all_inputs]
  set_false_path -to [all_outputs]
}

# ---- setup at WC ----
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_checks -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $block.rpt
