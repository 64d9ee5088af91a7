# ============================================================================
# die_size.tcl : core size for port count and macro columns
# ============================================================================

# Runs before the floorplan and may lower CORE_UTILIZATION or change
# CORE_ASPECT_RATIO.
set block  [ord::get_db_block]
set tech   [ord::get_db_tech]
set dbu    [expr {double([$block getDbUnitsPerMicron])}]
set margin [expr {double($::env(CORE_MARGIN))}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# ---- cell and macro area ----
set area   0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [$master getWidth] / $dbu * [$master getHeight] / $dbu}]
  if {[$master isBlock]} {
    lappend macros $master
  }
}

# The core keeps the aspect of the given size and is never made smaller.
proc set_core {width height why} {
  upvar area area
  set utilization [expr {min($::env(CORE_UTILIZATION), floor(1000.0 * $area / ($width * $height)) / 10.0)}]
  set aspect      [expr {$height / $width}]
  puts [format "Core utilization %.1f%% and aspect %.2f for %s" $utilization $aspect $why]
  set ::env(CORE_UTILIZATION)  $utilization
  set ::env(CORE_ASPECT_RATIO) $aspect
}

# ---- block of macros alone ----
# The register-file macros have every pin on their left edge. They stand in
# two columns back to back (macro_rows.tcl), so each pin faces the nearest
# side of the die across a channel of its own, and the ports there connect
# by straight wires. Rows of macros packed side by side left each pin edge a
# 4 um channel against the next macro, and global routing did not converge.
set channel    $::env(OC_MACRO_CHANNEL)
set macro_only [expr {[llength $macros] > 0 && [llength $macros] == [llength [$block getInsts]]}]
if {$macro_only} {
  set macro_width  0.0
  set macro_height 0.0
  foreach master $macros {
    set macro_width  [expr {max($macro_width, [$master getWidth] / $dbu)}]
    set macro_height [expr {max($macro_height, [$master getHeight] / $dbu)}]
  }
  set rows [expr {([llength $macros] + 1) / 2}]
  set width  [expr {2 * ($macro_width + 2 * $halo_x + $channel)}]
  set height [expr {$rows * ($macro_height + 2 * $halo_y)}]
  set_core $width $height "[llength $macros] macros in two columns"
}

# ---- macros with standard cells ----
# The macros stand in columns, each with a channel beside its pin edge
# (macro_rows.tcl). The smallest square core is found that holds every
# column with the macros in the order in which they will be placed.
proc columns_fit {side macros halo_x halo_y channel dbu} {
  set x     [expr {$channel + $halo_x}]
  set y     $halo_y
  set width 0
  foreach master $macros {
    set macro_width  [expr {[$master getWidth] / $dbu}]
    set macro_height [expr {[$master getHeight] / $dbu}]
    if {$macro_height + 2 * $halo_y > $side} {
      return 0
    }
    if {$y > $halo_y && $y + $macro_height + $halo_y > $side} {
      set x     [expr {$x + $width + 2 * $halo_x + $channel}]
      set y     $halo_y
      set width 0
    }
    set y     [expr {$y + $macro_height + 2 * $halo_y}]
    set width [expr {max($width, $macro_width)}]
  }
  return [expr {$x + $width + $halo_x <= $side}]
}

if {!$macro_only && [llength $macros] > 0} {
  set side [expr {sqrt($area / ($::env(CORE_UTILIZATION) / 100.0))}]
  while {![columns_fit $side $macros $halo_x $halo_y $channel $dbu]} {
    set side [expr {$side + 1.0}]
  }
  # Room for the snapping of the core to rows and sites
  set_core [expr {$side + 2.0}] [expr {$side + 2.0}] "[llength $macros] macros in columns"
}

# ---- ports ----
# Every port needs a place on the die edge at the pin placer's spacing of two
# tracks, with a quarter of the places to spare. Pins on adjacent tracks
# break the metal spacing rule of ASAP7 for pins of their length, and the
# router then repeats its stubborn iterations to the limit without clearing
# them. Each side takes the pin layers of its direction. The macro columns
# above leave more edge than their ports need.
set spare  1.25
set tracks 2
set ports  [llength [$block getBTerms]]
set places_per_um 0.0
foreach name [concat $::env(OC_PIN_LAYERS_H) $::env(OC_PIN_LAYERS_V)] {
  set pitch [expr {[[$tech findLayer $name] getPitch] / $dbu}]
  set places_per_um [expr {$places_per_um + 2.0 / ($tracks * $pitch)}]
}
set side [expr {$ports * $spare / $places_per_um - 2 * $margin}]
if {!$macro_only && $side > 0 && $area / ($side * $side) < $::env(CORE_UTILIZATION) / 100.0} {
  set_core $side $side "$ports ports"
}
