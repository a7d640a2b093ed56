# ============================================================================
# macro_pins.tcl : routing blockage over the pin edges of macros
# ============================================================================

# The register-file macros have 24 nm square M4 pins on one edge, 24 nm from
# their M4 supply stripes. A via dropped from M5 onto such a pin needs a
# minimum-area patch on M4 that reaches the stripes, so M5 and V4 are blocked
# over each pin edge and the router enters every pin on M4 from outside the
# macro. The blockage stops short of the supply straps, which already cover
# the pins beneath them.

set macro_pin_layer    M4
set macro_block_layers {M5 V4}
set macro_strap_layer  M5

# Wide-metal spacing of M4 and M5
set macro_block_margin 0.072

# ----------------------------------------------------------------------------
# Placement of a master point
# ----------------------------------------------------------------------------
proc macro_pin_point {orient width height x y} {
    switch -- $orient {
        R0    { return [list $x $y] }
        MX    { return [list $x [expr {$height - $y}]] }
        MY    { return [list [expr {$width - $x}] $y] }
        R180  { return [list [expr {$width - $x}] [expr {$height - $y}]] }
        R90   { return [list [expr {$height - $y}] $x] }
        R270  { return [list $y [expr {$width - $x}]] }
        MXR90 { return [list $y $x] }
        MYR90 { return [list [expr {$height - $y}] [expr {$width - $x}]] }
    }
    error "macro_pins.tcl: unknown orientation $orient"
}

# ----------------------------------------------------------------------------
# Signal pin shapes of a master, grouped by the edge they touch
# ----------------------------------------------------------------------------
proc macro_pin_edges {master layer_name} {
    set width  [$master getWidth]
    set height [$master getHeight]
    set edges  [dict create]

    foreach mterm [$master getMTerms] {
        if {[$mterm getSigType] ne "SIGNAL"} {
            continue
        }
        foreach mpin [$mterm getMPins] {
            foreach box [$mpin getGeometry] {
                set layer [$box getTechLayer]
                if {$layer eq "NULL" || [$layer getName] ne $layer_name} {
                    continue
                }
                set shape [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
                lassign $shape xmin ymin xmax ymax
                if {$xmin == 0} {
                    set edge left
                } elseif {$xmax == $width} {
                    set edge right
                } elseif {$ymin == 0} {
                    set edge bottom
                } elseif {$ymax == $height} {
                    set edge top
                } else {
                    continue
                }
                if {[dict exists $edges $edge]} {
                    lassign [dict get $edges $edge] exmin eymin exmax eymax
                    set shape [list [expr {min($xmin, $exmin)}] [expr {min($ymin, $eymin)}] \
                                    [expr {max($xmax, $exmax)}] [expr {max($ymax, $eymax)}]]
                }
                dict set edges $edge $shape
            }
        }
    }
    return $edges
}

# ----------------------------------------------------------------------------
# Supply straps on one layer
# ----------------------------------------------------------------------------
proc macro_supply_boxes {layer_name} {
    set boxes {}
    foreach net [[ord::get_db_block] getNets] {
        if {[$net getSigType] ni {POWER GROUND}} {
            continue
        }
        foreach swire [$net getSWires] {
            foreach box [$swire getWires] {
                if {[$box isVia] || [[$box getTechLayer] getName] ne $layer_name} {
                    continue
                }
                lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
            }
        }
    }
    return $boxes
}

# ----------------------------------------------------------------------------
# Pieces of a strip that keep clear of the straps
# ----------------------------------------------------------------------------
# A vertical strip is cut across x and a horizontal one across y.
proc macro_strip_pieces {strip straps spacing} {
    lassign $strip left bottom right top
    set vertical [expr {$top - $bottom > $right - $left}]
    if {$vertical} {
        set pieces [list [list $left $right]]
    } else {
        set pieces [list [list $bottom $top]]
    }

    foreach strap $straps {
        lassign $strap sleft sbottom sright stop
        if {$sleft >= $right + $spacing || $sright <= $left - $spacing ||
            $sbottom >= $top + $spacing || $stop <= $bottom - $spacing} {
            continue
        }
        if {$vertical} {
            set low  [expr {$sleft - $spacing}]
            set high [expr {$sright + $spacing}]
        } else {
            set low  [expr {$sbottom - $spacing}]
            set high [expr {$stop + $spacing}]
        }
        set kept {}
        foreach piece $pieces {
            lassign $piece start end
            if {$start < $low} {
                lappend kept [list $start [expr {min($end, $low)}]]
            }
            if {$end > $high} {
                lappend kept [list [expr {max($start, $high)}] $end]
            }
        }
        set pieces $kept
    }

    set boxes {}
    foreach piece $pieces {
        lassign $piece start end
        if {$vertical} {
            lappend boxes [list $start $bottom $end $top]
        } else {
            lappend boxes [list $left $start $right $end]
        }
    }
    return $boxes
}

# ----------------------------------------------------------------------------
# Blockages
# ----------------------------------------------------------------------------
proc macro_pin_blockages {pin_layer block_layers strap_layer margin} {
    set block  [ord::get_db_block]
    set tech   [[ord::get_db] getTech]
    set margin [ord::microns_to_dbu $margin]
    set straps [macro_supply_boxes $strap_layer]
    set count  0

    foreach inst [$block getInsts] {
        set master [$inst getMaster]
        if {![$master isBlock]} {
            continue
        }

        set width  [$master getWidth]
        set height [$master getHeight]
        set orient [$inst getOrient]
        set origin [$inst getBBox]

        dict for {edge strip} [macro_pin_edges $master $pin_layer] {
            lassign $strip xmin ymin xmax ymax
            if {$edge in {left right}} {
                set xmin [expr {$xmin - $margin}]
                set xmax [expr {$xmax + $margin}]
            } else {
                set ymin [expr {$ymin - $margin}]
                set ymax [expr {$ymax + $margin}]
            }

            lassign [macro_pin_point $orient $width $height $xmin $ymin] x0 y0
            lassign [macro_pin_point $orient $width $height $xmax $ymax] x1 y1
            set left   [expr {[$origin xMin] + min($x0, $x1)}]
            set bottom [expr {[$origin yMin] + min($y0, $y1)}]
            set right  [expr {[$origin xMin] + max($x0, $x1)}]
            set top    [expr {[$origin yMin] + max($y0, $y1)}]

            set strip [list $left $bottom $right $top]
            foreach piece [macro_strip_pieces $strip $straps $margin] {
                foreach layer_name $block_layers {
                    odb::dbObstruction_create $block [$tech findLayer $layer_name] {*}$piece
                }
            }
            incr count
        }
    }
    puts "macro_pins.tcl: [join $block_layers /] blocked over $count macro pin edges"
}

macro_pin_blockages $macro_pin_layer $macro_block_layers $macro_strap_layer \
    $macro_block_margin
