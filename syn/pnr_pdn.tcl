# Unit layout power grid

# Start from the platform grid
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Halve the pitch of the core M5 straps
# The platform pitch of 5.4 um is wider than fakeram_64x20 (5.32 um), so a
# macro placed between two straps was left without VDD on its M4 pins. A
# second set of straps between the first keeps every macro crossed by both
# nets.
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} \
  -offset {3.0}
