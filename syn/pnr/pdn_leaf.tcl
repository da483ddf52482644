# SUPPLY NETS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# LEAF GRID
# No layer above M4 is used, so the abstract leaves M5 to M7 to the parent. The stripe
# widths are the ones the wide power via rules of the tech LEF are written for.
define_pdn_grid -name {leaf} -voltage_domains {CORE} -pins {M4}
add_pdn_stripe -grid {leaf} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {leaf} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {leaf} -layer {M3} -width {0.234} -spacing {0.072} -pitch {10.8} \
  -offset {2.0} -snap_to_grid
add_pdn_stripe -grid {leaf} -layer {M4} -width {0.216} -spacing {0.072} -pitch {10.8} \
  -offset {2.0} -snap_to_grid
add_pdn_connect -grid {leaf} -layers {M1 M2}
add_pdn_connect -grid {leaf} -layers {M2 M3}
add_pdn_connect -grid {leaf} -layers {M3 M4}
