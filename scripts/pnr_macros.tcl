# Macro placement of a unit, sourced by the flow before its macro placer

# A unit holds one or two RAM macros, which go side by side at the lower left of the core. Fixed macros
# leave the annealing of the macro placer nothing to do, which took ten minutes for one macro. The RAM
# macros have every pin on their left edge, so they are mirrored (MY) to turn the pins towards the cells
# instead of the core boundary.
set block [ord::get_db_block]
set microns [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set x [expr {[$core xMin] / $microns + $halo_x}]
set y [expr {[$core yMin] / $microns + $halo_y}]
foreach inst [find_macros] {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
  set x [expr {$x + [[$inst getMaster] getWidth] / $microns + 2 * $halo_x}]
}
