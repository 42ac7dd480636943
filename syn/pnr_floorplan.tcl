# DIE FOR THE PINS
# A unit with wide ports needs more edge than a die sized by its cells gives. The die grows until
# every pin has TIC_PIN_PITCH um of edge, because detailed routing of tic_ctx did not converge with
# 0.1 um per pin. The core keeps the flow's margin.
set block [ord::get_db_block]
set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  set area [expr {$area + $width * $height}]
}
set margin $::env(CORE_MARGIN)
set cell_side [expr {sqrt($area / ($::env(CORE_UTILIZATION) / 100.0)) + 2 * $margin}]
set pin_side [expr {$pins * $::env(TIC_PIN_PITCH) / 4.0}]
if { $pin_side > $cell_side } {
  set side [expr {int(ceil($pin_side))}]
  puts [format "Die of %d um for %d pins, where %.0f um^2 of cells need %.1f um" $side $pins $area \
    $cell_side]
  set ::env(DIE_AREA) "0 0 $side $side"
  set ::env(CORE_AREA) "$margin $margin [expr {$side - $margin}] [expr {$side - $margin}]"
  unset ::env(CORE_UTILIZATION)
}
