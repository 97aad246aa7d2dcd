# RAM macros in columns along the left and right edges of the core (MACRO_PLACEMENT_TCL)

# The macro placer scattered small macros over the whole core, and the clock tree then reached the
# registers between them through long detours while the macros got short branches. We stack them
# at the two side edges instead, in name order so that the banks of one buffer stay together, with
# their pins towards the middle. The channel between two columns takes the pins of the outer one,
# so it is wider than the halos.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x0 [expr {[$core xMin] / double($dbu)}]
set core_y0 [expr {[$core yMin] / double($dbu)}]
set core_x1 [expr {[$core xMax] / double($dbu)}]
set core_y1 [expr {[$core yMax] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 12.0
set keepout [expr {[info exists ::env(MACRO_PIN_KEEPOUT)] ? $::env(MACRO_PIN_KEEPOUT) : 0.0}]
set align [expr {[info exists ::env(MACRO_FACE_ALIGN)] && $::env(MACRO_FACE_ALIGN)}]

proc macro_size {inst dbu} {
  set master [$inst getMaster]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

# Macros by name
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]

# Split by stacked height, first half to the left edge
set total 0.0
foreach name $names {
  lassign [macro_size [$block findInst $name] $dbu] width height
  set total [expr {$total + $height + 2 * $halo_y}]
}
set left {}
set right {}
set stacked 0.0
foreach name $names {
  lassign [macro_size [$block findInst $name] $dbu] width height
  if {$stacked < $total / 2.0} {
    lappend left $name
  } else {
    lappend right $name
  }
  set stacked [expr {$stacked + $height + 2 * $halo_y}]
}

# With MACRO_SIDES set to balanced, each bank (the macros of one RAM wrapper) goes whole to the
# side that has less stacked so far, in name order. rx needs this: split by name, its left side
# took every landing-buffer macro and its pins congested the channels there.
if {[info exists ::env(MACRO_SIDES)] && $::env(MACRO_SIDES) eq "balanced"} {
  set groups {}
  foreach name $names {
    set key [regsub {\.u_ram\..*$} $name {}]
    dict lappend groups $key $name
  }
  set left {}
  set right {}
  set left_height 0.0
  set right_height 0.0
  dict for {key members} $groups {
    set height_sum 0.0
    foreach name $members {
      lassign [macro_size [$block findInst $name] $dbu] width height
      set height_sum [expr {$height_sum + $height + 2 * $halo_y}]
    }
    if {$left_height <= $right_height} {
      lappend left {*}$members
      set left_height [expr {$left_height + $height_sum}]
    } else {
      lappend right {*}$members
      set right_height [expr {$right_height + $height_sum}]
    }
  }
}

# Columns from the edge inwards, each filled bottom to top
proc place_side {names side} {
  upvar block block dbu dbu core_x0 core_x0 core_y0 core_y0 core_x1 core_x1 core_y1 core_y1
  upvar halo_x halo_x halo_y halo_y channel channel keepout keepout align align
  set edge [expr {$side eq "left" ? $core_x0 + $halo_x : $core_x1 - $halo_x}]
  set y [expr {$core_y0 + $halo_y}]
  set column_width 0.0

  # With the faces aligned, a narrow macro stands back from the edge so that its pins line up with
  # those of the wide ones, and no notch between its neighbours hems them in.
  set side_width 0.0
  foreach name $names {
    lassign [macro_size [$block findInst $name] $dbu] width height
    set side_width [expr {max($side_width, $width)}]
  }

  foreach name $names {
    lassign [macro_size [$block findInst $name] $dbu] width height
    set offset [expr {$align ? $side_width - $width : 0.0}]
    if {$y + $height + $halo_y > $core_y1} {
      set step [expr {$column_width + $channel}]
      set edge [expr {$side eq "left" ? $edge + $step : $edge - $step}]
      set y [expr {$core_y0 + $halo_y}]
      set column_width 0.0
    }
    set column_width [expr {max($column_width, $width)}]

    # The pins are on the west edge of the master, so the left column is mirrored
    if {$side eq "left"} {
      place_macro -macro_name $name -location [list [expr {$edge + $offset}] $y] -orientation MY
      set face [expr {$edge + $offset + $width}]
      set keep_x0 $face
      set keep_x1 [expr {$face + $keepout}]
    } else {
      set face [expr {$edge - $offset - $width}]
      place_macro -macro_name $name -location [list $face $y] -orientation R0
      set keep_x0 [expr {$face - $keepout}]
      set keep_x1 $face
    }

    # No cells right in front of the pins, so that the router can reach them. The blockage is soft,
    # because the row-end and tap cells that the flow places next to the macro lie in it.
    if {$keepout > 0} {
      set keep [odb::dbBlockage_create $block [expr {round($keep_x0 * $dbu)}] \
        [expr {round($y * $dbu)}] [expr {round($keep_x1 * $dbu)}] \
        [expr {round(($y + $height) * $dbu)}]]
      $keep setSoft
    }
    set y [expr {$y + $height + 2 * $halo_y}]
  }
}

place_side $left left
place_side $right right
