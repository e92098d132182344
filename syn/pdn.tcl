# Power grid of the lane: rails on M1 and M2, straps on M5 and M6, and the
# register files tied to the M5 straps away from their pin edge

# supply nets
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# standard-cell grid
set rail_width 0.018
set row_pitch 0.54
set m5_width 0.12
set m5_spacing 0.072
set strap_pitch 5.4

define_pdn_grid -name core -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid core -layer M1 -width $rail_width -pitch $row_pitch -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width $rail_width -pitch $row_pitch -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width $m5_width -spacing $m5_spacing -pitch $strap_pitch \
  -offset 2.7
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch $strap_pitch -offset 1.35
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# Register files. Their signal pins are a strip of M4 along one edge, beside
# the M4 supply pins, and a strap or via near that strip leaves the router no
# room there. Each macro therefore gets its own two pairs of M5 straps, 3 um
# or more from the pin edge, and the halo on the pin side keeps the core
# straps as far outside it as the rows are cut (a wider halo would overlap
# the rows). The pins are on the west edge in R0 and MX and on the east edge
# in MY and R180.
set pin_keepout $::env(MACRO_ROWS_HALO_X)
set macro_strap_pitch 3.0

foreach {grid orients halo offset} [list \
  macro_pins_west {R0 MX} [list $pin_keepout 0.5 0.5 0.5] 3.0 \
  macro_pins_east {MY R180} [list 0.5 0.5 $pin_keepout 0.5] 1.0] {
  define_pdn_grid -name $grid -macro -cells {fakeregfile_.*} -orient $orients -halo $halo \
    -voltage_domains {CORE}
  add_pdn_stripe -grid $grid -layer M5 -width $m5_width -spacing $m5_spacing \
    -pitch $macro_strap_pitch -offset $offset -number_of_straps 2
  add_pdn_connect -grid $grid -layers {M4 M5}
  add_pdn_connect -grid $grid -layers {M5 M6}
}
