# Queue macros of the DMA, placed by hand
#
# The macro placer's positions for the DMA left a few hundred router
# violations at the pin edges of the register files, at every core
# utilization from 18 to 30 % and halos of 10 to 20 um. These positions,
# taken from a layout that routed clean, face every pin edge into an open
# channel.
set meas_tiles {u_meas_queue.g_word_addr.u_ram.g_macros}
set sym_tiles {u_sym_queue.g_wide_addr.u_ram.g_macros}

foreach {name x y orientation} [list \
    "$meas_tiles.g_row\\\[0\\\].g_column\\\[0\\\].g_128x64.u_tile" 107.514 82.176 R0 \
    "$meas_tiles.g_row\\\[1\\\].g_column\\\[0\\\].g_128x64.u_tile" 78.942 82.176 R0 \
    "$meas_tiles.g_row\\\[2\\\].g_column\\\[0\\\].g_128x64.u_tile" 107.514 27.624 MX \
    "$meas_tiles.g_row\\\[3\\\].g_column\\\[0\\\].g_128x64.u_tile" 78.942 27.600 R0 \
    "$sym_tiles.g_row\\\[0\\\].g_column\\\[0\\\].g_64x64.u_tile" 50.381 65.472 R0 \
    "$sym_tiles.g_row\\\[0\\\].g_column\\\[1\\\].g_64x64.u_tile" 11.026 29.616 MY] {
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
