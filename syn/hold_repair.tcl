# Hold repair without the buffer cap
# Inputs may change 20 ps after the ideal clock edge, while the clock tree
# reaches the registers some 130 ps later at the slow corner, so every input
# that goes straight to a register needs a chain of hold buffers. On units with
# wide input ports that takes more than the resizer's default cap of 20 % of the
# instances, and the repair would stop with hold still missed.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
