# Power grid with straps over narrow macros

source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Strap every macro on M5 at 2 um. A fakeram_512x8 (4.18 um wide) can sit
# between two core straps of the 5.4 um pitch and then gets no power
# (PDN-0232).
foreach grid {CORE_macro_grid_1 CORE_macro_grid_2} {
  add_pdn_stripe -grid $grid -layer M5 -width 0.12 -spacing 0.072 -pitch 2.0 -offset 1.0
  add_pdn_connect -grid $grid -layers {M5 M6}
}
