# message RAM against the top edge of the core, centred, pins facing down
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]
set site_width 0.48
set row_height 3.78

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "BLOCK" } {
    continue
  }
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set x [expr { $core_lx + $site_width * floor(($core_ux - $core_lx - $width) / 2 / $site_width) }]
  set y [expr { $core_ly + $row_height * floor(($core_uy - $core_ly - $height) / $row_height) }]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
