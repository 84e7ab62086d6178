# Clock pin in the middle of the bottom edge

set block [ord::get_db_block]
set die [$block getDieArea]
set width [expr {double([$die xMax] - [$die xMin]) / [$block getDbUnitsPerMicron]}]
set_io_pin_constraint -pin_names clk \
  -region [format "bottom:%.1f-%.1f" [expr {0.45 * $width}] [expr {0.55 * $width}]]
