# Puts each bus of a leaf or of the array on the edge that faces where it comes from or goes to.

# PORT BITS
# Bits are grouped by port name and sorted by index.
set ports [dict create]
foreach bterm [[ord::get_db_block] getBTerms] {
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  set name [$bterm getName]
  regexp {^[^\[]+} $name port
  dict lappend ports $port $name
}

proc port_bits { ports names } {
  set bits {}
  foreach name $names {
    if { ![dict exists $ports $name] } {
      error "pins: no port $name"
    }
    lappend bits {*}[lsort -dictionary [dict get $ports $name]]
  }
  return $bits
}

proc lower_half { bits } {
  return [lrange $bits 0 [expr { [llength $bits] / 2 - 1 }]]
}

proc upper_half { bits } {
  return [lrange $bits [expr { [llength $bits] / 2 }] end]
}

# EDGES
switch $::env(DESIGN_NAME) {
  mxu_pe {
    # The A operand and the row controls run along the row, the B operand down the
    # column, and the result leaves at the bottom toward the drain register.
    set a_bits [port_bits $ports {i_a}]
    set b_bits [port_bits $ports {i_b}]
    set controls [port_bits $ports {i_clk i_rst_n i_gate_en i_scan_en i_valid i_load i_fp}]
    set edges [dict create \
      left [concat $controls [lower_half $a_bits]] \
      right [upper_half $a_bits] \
      top [lower_half $b_bits] \
      bottom [concat [upper_half $b_bits] [port_bits $ports {o_pe}]]]
  }
  mxu_res_lane {
    # The drain bus and the C word come in at the top, and the result leaves at the bottom.
    set edges [dict create \
      top [port_bits $ports {i_clk i_rst_n i_valid i_fmt i_pe i_c}] \
      bottom [port_bits $ports {o_valid o_result o_fflags}]]
  }
  mxu_arr {
    # The B operands come down the columns from the top, the A operands and every control
    # along the rows from the left. The drain buses of the upper half of the row pairs leave
    # at the top and the rest at the bottom, where the two result halves sit, and the op for
    # mxu_res leaves beside the lower half. The pin placer then picks the place on each edge
    # nearest the leaf pins it feeds.
    set drain_bits [port_bits $ports {o_drain_bus}]
    set edges [dict create \
      left [port_bits $ports {i_clk i_rst_n i_gate_en i_scan_en i_drain i_arr_ctl i_pe_ctl
        i_a_opnd}] \
      top [concat [port_bits $ports {i_b_opnd}] [lower_half $drain_bits]] \
      bottom [concat [upper_half $drain_bits] [port_bits $ports {o_arr_ctl}]]]
  }
  mxu_res {
    # Each half's drain buses come in at the edge where its lanes sit, the lower pairs at the
    # top and the rest at the bottom, and the tile ports and controls at the sides.
    set drain_bits [port_bits $ports {i_drain_bus}]
    set edges [dict create \
      top [lower_half $drain_bits] \
      bottom [upper_half $drain_bits] \
      left [port_bits $ports {i_clk i_rst_n i_arr_ctl i_drain_next i_czero i_crow_rd i_crow_wr}] \
      right [port_bits $ports {o_crow_rd_data o_fflags_set}]]
  }
  default {
    error "pins: no pin sides for $::env(DESIGN_NAME)"
  }
}

# Every port must be given an edge, so a new port is not left to the placer.
set placed [concat {*}[dict values $edges]]
set all_bits [concat {*}[dict values $ports]]
if { [llength $placed] != [llength $all_bits] || [llength [lsort -unique $placed]] != [llength $all_bits] } {
  error "pins: [llength $placed] pins given an edge, [llength $all_bits] ports"
}
dict for {edge bits} $edges {
  set_io_pin_constraint -pin_names $bits -region $edge:*
}
