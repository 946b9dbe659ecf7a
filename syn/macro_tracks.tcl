set block [ord::get_db_block]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # SIDE WITH THE SIGNAL PINS
  set left 0
  set right 0
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin_box [$iterm getBBox]
    if {[$pin_box xMin] == [$box xMin]} {
      incr left
    } elseif {[$pin_box xMax] == [$box xMax]} {
      incr right
    } else {
      continue
    }
    if {$pin_layer eq ""} {
      set pin_layer [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer]
    }
  }
  if {$left == 0 && $right == 0} {
    continue
  }
  set edge [expr {$left >= $right ? [$box xMin] : [$box xMax]}]

  # NEAREST VERTICAL TRACK ABOVE THE PINS
  set track_layer [$pin_layer getUpperLayer]
  while {$track_layer ne "NULL" && [$track_layer getDirection] ne "VERTICAL"} {
    set track_layer [$track_layer getUpperLayer]
  }
  if {$track_layer eq "NULL"} {
    continue
  }
  lassign [[$block findTrackGrid $track_layer] getGridPatternX 0] origin count step
  set down [expr {($edge - $origin) % $step}]
  if {$down == 0} {
    continue
  }
  set shifts [list [expr {-$down}] [expr {$step - $down}]]
  if {2 * $down > $step} {
    set shifts [lreverse $shifts]
  }
  set shift ""
  foreach candidate $shifts {
    if {[$box xMin] + $candidate >= [$core xMin] && [$box xMax] + $candidate <= [$core xMax]} {
      set shift $candidate
      break
    }
  }
  if {$shift eq ""} {
    puts "[$inst getName]: no track in the core for the pin edge, left in place"
    continue
  }

  # MOVE THE MACRO AND ITS HALO
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getOrigin] x y
  $inst setOrigin [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  foreach blockage [$block getBlockages] {
    if {[$blockage getInstance] eq "NULL" || [[$blockage getInstance] getName] ne [$inst getName]} {
      continue
    }
    set halo [$blockage getBBox]
    set moved [odb::dbBlockage_create $block [expr {[$halo xMin] + $shift}] [$halo yMin] \
      [expr {[$halo xMax] + $shift}] [$halo yMax] $inst]
    if {[$blockage isSoft]} {
      $moved setSoft
    }
    $moved setMaxDensity [$blockage getMaxDensity]
    odb::dbBlockage_destroy $blockage
  }
  puts "[$inst getName]: moved by $shift dbu onto a track of [$track_layer getName]"
}
