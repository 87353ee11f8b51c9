# VIEW OF A CHILD FOR ITS PARENT
# The flow writes a child's abstract with every used layer blocked over the
# whole child. A leaf routes a few short wires on M7, so M7 is blocked above
# its M6 power pins and the parent grid cannot reach them. The view keeps
# that abstract and replaces the obstructions above the power pins with the
# real shapes of the routed child.
read_db $::env(THN_CHILD_ODB)
set block [ord::get_db_block]

# TOP POWER PIN LAYER
set pin_level 0
foreach bterm [$block getBTerms] {
  if { [lsearch {POWER GROUND} [$bterm getSigType]] < 0 } {
    continue
  }
  foreach bpin [$bterm getBPins] {
    foreach box [$bpin getBoxes] {
      set level [[$box getTechLayer] getRoutingLevel]
      if { $level > $pin_level } {
        set pin_level $level
      }
    }
  }
}
if { $pin_level == 0 } {
  error "[$block getName] has no power pins"
}

set blanket_file $::env(THN_VIEW).blanket
set detail_file $::env(THN_VIEW).detail
write_abstract_lef -bloat_occupied_layers $blanket_file
write_abstract_lef -bloat_factor 0 $detail_file

proc upper_layer { name pin_level } {
  set layer [[ord::get_db_tech] findLayer $name]
  return [expr { $layer ne "NULL" && [$layer getRoutingLevel] > $pin_level }]
}

# DETAILED OBSTRUCTIONS
set detail [dict create]
set in_obs 0
set layer ""
set stream [open $detail_file]
while { [gets $stream line] >= 0 } {
  if { [regexp {^\s*OBS\s*$} $line] } {
    set in_obs 1
  } elseif { $in_obs && [regexp {^\s*LAYER\s+(\S+)\s*;} $line -> layer] } {
    dict set detail $layer {}
  } elseif { $in_obs && [regexp {^\s*END\s*$} $line] } {
    set in_obs 0
  } elseif { $in_obs && [upper_layer $layer $pin_level] } {
    dict lappend detail $layer $line
  }
}
close $stream

# SPLICE
set in_obs 0
set replace 0
set input [open $blanket_file]
set output [open $::env(THN_VIEW) w]
while { [gets $input line] >= 0 } {
  if { [regexp {^\s*OBS\s*$} $line] } {
    set in_obs 1
  } elseif { $in_obs && [regexp {^\s*LAYER\s+(\S+)\s*;} $line -> layer] } {
    set replace [upper_layer $layer $pin_level]
    puts $output $line
    if { $replace } {
      if { ![dict exists $detail $layer] } {
        error "no detailed obstructions on $layer"
      }
      foreach rect [dict get $detail $layer] {
        puts $output $rect
      }
      puts "View of [$block getName]: [llength [dict get $detail $layer]] obstructions on $layer"
    }
    continue
  } elseif { $in_obs && [regexp {^\s*END\s*$} $line] } {
    set in_obs 0
    set replace 0
  }
  if { !$replace } {
    puts $output $line
  }
}
close $input
close $output
file delete $blanket_file $detail_file
